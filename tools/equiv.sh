#!/bin/bash
# Proves a netlist equal to the RTL of one top with eqcheck, macros compared at their pins:
# equiv.sh TOP NETLIST STAGES WORK_DIR LIST..  (STAGES is a folder of gatesyn's -stages, or -)
# EQUIV_PARAMETERS gives the top's parameters as NAME=VALUE words, as SYNTH_PARAMETERS did.
set -euo pipefail
if [ $# -lt 5 ]; then
  echo "usage: $0 TOP NETLIST STAGES WORK_DIR LIST.." >&2
  exit 2
fi
top=$1
netlist=$(realpath "$2")
stages=$3
work=$4
shift 4
lists=("$@")
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macro=fakeregfile_128x64
threads=${EQUIV_THREADS:-2}
budget=${EQUIV_BUDGET_S:-3000}
parameters=()
for parameter in ${EQUIV_PARAMETERS:-}; do
  parameters+=(-G "$parameter")
done

# INPUTS
# eqcheck refuses inputs in its working folder and paths through links, so they are copied below it.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
hints=""
if [ "$stages" != "-" ]; then
  cp -r "$(realpath "$stages")" "$work/in/stages"
  hints="hints: ['in/stages']"
fi
libs=()
for group in AO INVBUF OA SIMPLE SEQ; do
  for lib in "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*; do
    libs+=("$lib")
  done
done
libs+=("$lib_dir/$macro.lib")
lib_list=$(printf "'%s', " "${libs[@]}")

# SOURCES
# The macro's simulation model is left out, so that its Liberty cell stands for it in the
# reference, as in synthesis and in the stages.
: > "$work/sources.f"
for list in "${lists[@]}"; do
  list_dir=$(dirname "$(realpath "$list")")
  grep -v '^\s*\(//\|#\|$\)' "$list" | while read -r line; do
    case $line in
      +incdir+*) echo "+incdir+$list_dir/${line#+incdir+}" ;;
      */$macro.*|$macro.*) ;;
      *) echo "$list_dir/$line" ;;
    esac
  done >> "$work/sources.f"
done

# REFERENCE
gatesyn ref --top "$top" -D LRP_ASAP7_MACROS "${parameters[@]}" --lib "$lib_dir/$macro.lib" \
  -f "$work/sources.f" -o "$work/in/ref.v" --findings "$work/in/ref.findings" > "$work/ref.log" 2>&1

# JOB
# Where the RTL leaves a value open (x), the netlist may take any value there.
golden_x=free
if grep -q '^x' "$work/in/ref.findings"; then
  golden_x=dont_care
fi
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v']
  - ['in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
reset: {rst_ni: 0}
reset_cycles: 4
$hints
budget_wall_s: $budget
threads: $threads
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -n 5 run.log
case $status in
  0) echo "PASS $top: the netlist is equal to the RTL" ;;
  1) echo "FAIL $top: the netlist differs from the RTL" ;;
  2) echo "FAIL $top: no answer within the budget" ;;
  *) echo "FAIL $top: the checker could not run (exit $status)" ;;
esac
exit $status
