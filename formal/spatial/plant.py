#!/usr/bin/env python3
"""Apply each deliberate test bug to a copy of the RTL, then run the spatial proof and testbench."""
import argparse
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CYCLE_PS = 3000  # testbench clock period

# Each bug is a list of (file under rtl, text, replacement); every text must occur exactly once.
# The harness names the ring's slots by their count, so a bug that changes the count changes it
# there too.
BUGS = {
    "slots_short": [
        ("lrp_spatial.sv",
         "  localparam int unsigned Slots = 2 * ColsLimit + 3;\n",
         "  localparam int unsigned Slots = 2 * ColsLimit + 2;\n"),
        ("lrp_spatial.sv",
         "RingHoldsNeighbourhood, Slots == 2 * ColsLimit + 3",
         "RingHoldsNeighbourhood, Slots == 2 * ColsLimit + 2"),
        ("../formal/spatial/lrp_spatial_formal.sv",
         "  localparam int unsigned Slots = 2 * ColsLimit + 3;\n",
         "  localparam int unsigned Slots = 2 * ColsLimit + 2;\n"),
    ],
    "previous_frame": [
        ("lrp_spatial.sv",
         "      in_slot_q    <= '0;\n      input_done_q <= 1'b0;\n",
         "      input_done_q <= 1'b0;\n"),
    ],
    "early_frame": [
        ("lrp_spatial.sv",
         "  logic modes_pop;\n",
         "  logic modes_pop;\n  logic out_done_q;\n"),
        ("lrp_spatial.sv",
         "  group_t out_group_q;\n  logic out_done_q;\n",
         "  group_t out_group_q;\n"),
        ("lrp_spatial.sv",
         "      in_ready_o = !ring_busy_q && !modes_full && out_ready_i;\n",
         "      in_ready_o = (!ring_busy_q || out_done_q) && !modes_full && out_ready_i;\n"),
    ],
    "next_group": [
        ("lrp_spatial.sv",
         "      .read_group_i  (GroupAddrWidth'(out_group_q)),\n",
         "      .read_group_i  (GroupAddrWidth'(out_group_q + 1'b1)),\n"),
    ],
}


def plant(name, folder):
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    shutil.copytree(os.path.join(ROOT, "formal", "spatial"),
                    os.path.join(folder, "formal", "spatial"))
    for file, text, replacement in BUGS[name]:
        path = os.path.join(folder, "rtl", file)
        with open(path) as handle:
            source = handle.read()
        if source.count(text) != 1:
            raise SystemExit(f"{name}: the text to replace in {file} occurs "
                             f"{source.count(text)} times")
        with open(path, "w") as handle:
            handle.write(source.replace(text, replacement))


def prove(folder, task, timeout):
    """Return whether an assertion failed, and a note of where."""
    job = os.path.join(folder, "formal", "spatial")
    workdir = os.path.join(folder, "proof")
    try:
        result = subprocess.run(
            ["sby", "-f", "--prefix", workdir, "lrp_spatial.sby", task], cwd=job,
            capture_output=True, text=True, timeout=timeout)
        log = result.stdout
    except subprocess.TimeoutExpired:
        return False, "timed out"
    status = "no status"
    status_file = f"{workdir}_{task}/status"
    if os.path.exists(status_file):
        with open(status_file) as handle:
            status = handle.read().split()[0]
    failed = re.search(r"(basecase|induction|engine_\d+): .*Assert failed in \S+ (\S+):(\d+)", log)
    if not failed:
        return False, status
    step = "induction" if failed.group(1) == "induction" else "basecase"
    where = f"{status}, {step} fails at {failed.group(2)}:{failed.group(3)}"
    source = os.path.join(job, failed.group(2))
    if not os.path.exists(source):
        source = os.path.join(folder, "rtl", failed.group(2))
    if os.path.exists(source):
        with open(source) as handle:
            line = handle.read().splitlines()[int(failed.group(3)) - 1]
        check = re.search(r"assert \((\w+)\)", line)
        if check:
            where += f" ({check.group(1)})"
    if step == "basecase":
        steps = re.findall(r"Checking assertions in step (\d+)", log[:log.find(failed.group(0))])
        if steps:
            where += f", step {steps[-1]}"
    return True, where


def simulate(folder, seed, timeout):
    """Return whether an assertion or the watchdog stopped the testbench, and its first failures."""
    build = os.path.join(folder, "sim")
    os.makedirs(build, exist_ok=True)
    files = os.path.join(folder, "formal", "spatial", "sim.f")
    try:
        command = os.environ["SIM"].split() + ["-F", files, "--top", "tb_lrp_spatial_formal",
                                               "--seed", str(seed), f"+seed={seed}"]
        result = subprocess.run(command, cwd=build, capture_output=True, text=True,
                                timeout=timeout)
        log = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return False, "timed out"
    # The harness's checks in the order they first fail, then the unit's, then the watchdog
    for scope in (r"u_harness\.\w+", r"[\w.]+"):
        first = {}
        for error in re.finditer(r"ERROR: .*\[tb_lrp_spatial_formal\." + scope +
                                 r"\] assertion (\w+) failed\s*\n\s*Time: (\d+)", log):
            first.setdefault(error.group(1), int(error.group(2)) // CYCLE_PS)
        if first and result.returncode != 0:
            return True, ", ".join(f"{name} fails at cycle {cycle}"
                                   for name, cycle in sorted(first.items(),
                                                             key=lambda x: x[1])[:3])
    failed = re.search(r"FAIL tb_lrp_spatial_formal (.*)", log)
    if failed:
        return True, f"FAIL {failed.group(1)}"
    if "PASS tb_lrp_spatial_formal" in log and result.returncode == 0:
        return False, "PASS"
    return False, f"no verdict (exit {result.returncode})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("bugs", nargs="*", default=list(BUGS))
    parser.add_argument("--task", default="prove_cols4")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bmc", action="store_true",
                        help="also run the bounded task from reset, for a trace")
    args = parser.parse_intermixed_args()
    if not os.environ.get("SIM"):
        raise SystemExit("SIM, the simulator command, is not set")
    caught = 0
    for name in args.bugs:
        folder = os.path.abspath(os.path.join(args.build, name))
        plant(name, folder)
        start = time.time()
        proof_caught, proof = prove(folder, args.task, args.timeout)
        if args.bmc:
            _, trace = prove(folder, "bmc", args.timeout)
            proof += f"; from reset with 8 channels {trace}"
        simulation_caught, simulation = simulate(folder, args.seed, args.timeout)
        print(f"{name}: proof {proof} ({time.time() - start:.0f} s); testbench {simulation}",
              flush=True)
        if proof_caught and simulation_caught:
            caught += 1
    print(f"{caught} of {len(args.bugs)} caught by both")
    return 0 if caught == len(args.bugs) else 1


if __name__ == "__main__":
    sys.exit(main())
