#!/bin/bash
set -u
if [ $# -ne 2 ]; then
  echo "usage: $0 <case_dir> <seed>" >&2
  exit 2
fi
if [ -z "${SIM_CMD:-}" ]; then
  echo "FAIL: SIM_CMD is not set" >&2
  exit 2
fi

case_dir=$(cd "$1" && pwd) || exit 2
seed=$2
here=$(cd "$(dirname "$0")" && pwd)
name=$(basename "$case_dir")

rm -rf "$case_dir/obs"
mkdir -p "$case_dir/obs"
# SIM_CMD runs tb_lrp_top, with {seed} replaced by the seed. A case with +x_init=1 also needs
# SIM_XINIT_ARGS, the simulator's options for a random initial state of lrp_top. With
# TOP_FOUR_STATE=1 every case starts instead from the unknown state, with its first reset late
# (+x_init=1), and SIM_XSTART_ARGS replaces SIM_XINIT_ARGS.
mapfile -t plusargs < <(grep -v '^[[:space:]]*$' "$case_dir/plusargs.txt")
command=${SIM_CMD//\{seed\}/$seed}
if [ "${TOP_FOUR_STATE:-0}" = 1 ]; then
  if [ -z "${SIM_XSTART_ARGS+set}" ]; then
    echo "FAIL $name: the four-state run needs SIM_XSTART_ARGS" >&2
    exit 1
  fi
  mapfile -t plusargs < <(printf '%s\n' "${plusargs[@]}" | grep -v '^+x_init=')
  plusargs+=("+x_init=1")
  command="$command ${SIM_XSTART_ARGS//\{seed\}/$seed}"
elif grep -qx '+x_init=1' "$case_dir/plusargs.txt"; then
  if [ -z "${SIM_XINIT_ARGS:-}" ]; then
    echo "FAIL $name: +x_init=1 needs SIM_XINIT_ARGS" >&2
    exit 1
  fi
  command="$command ${SIM_XINIT_ARGS//\{seed\}/$seed}"
fi

# SIMULATION
$command +case="$case_dir" +seed="$seed" "${plusargs[@]}" > "$case_dir/obs/sim.log" 2>&1
status=$?
grep -a '^PASS tb_lrp_top\|^FAIL tb_lrp_top' "$case_dir/obs/sim.log" | head -n 5
if [ $status -ne 0 ] || ! grep -aq '^PASS tb_lrp_top' "$case_dir/obs/sim.log"; then
  echo "FAIL $name: simulation exit $status, log in obs/sim.log"
  exit 1
fi

# MODEL CHECK
PYTHONPATH="$here/../model${PYTHONPATH:+:$PYTHONPATH}" python3 -m lrp_model.check "$case_dir"
