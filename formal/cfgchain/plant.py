#!/usr/bin/env python3
"""Apply each deliberate test bug to a copy of the RTL, then run the proof and the testbench on it."""
import argparse
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

# Each bug is a list of (file, text, replacement); every text must occur exactly once.
BUGS = {
    "committed_id": [
        ("lrp_shot.sv",
         "          cfg_id: frame_now.cfg_id,\n",
         "          cfg_id: next_snapshot_i.cfg_id,\n"),
    ],
    "late_snapshot": [
        ("lrp_regs_bank.sv",
         "      snapshots_d[boundary_buffer_i] = next_snapshot;\n",
         ""),
        ("lrp_regs_bank.sv",
         "    dump_remaining_d = dump_remaining_q;\n    if (boundary_i) begin\n",
         "    dump_remaining_d = dump_remaining_q;\n"
         "    if (late_boundary_q) begin\n"
         "      snapshots_d[late_buffer_q] = next_snapshot;\n"
         "    end\n"
         "    if (boundary_i) begin\n"),
        ("lrp_regs_bank.sv",
         "  // An accepted commit restarts the alternation and the dump counts",
         "  logic late_boundary_q;\n"
         "  buffer_t late_buffer_q;\n"
         "  always_ff @(posedge clk_i or negedge rst_ni) begin\n"
         "    if (!rst_ni) begin\n"
         "      late_boundary_q <= 1'b0;\n"
         "      late_buffer_q <= '0;\n"
         "    end else begin\n"
         "      late_boundary_q <= boundary_i;\n"
         "      late_buffer_q <= boundary_buffer_i;\n"
         "    end\n"
         "  end\n\n"
         "  // An accepted commit restarts the alternation and the dump counts"),
    ],
    "first_gates": [
        ("lrp_regs_bank.sv",
         "  assign gate_profile = commit_accepted ? shadow_q.profile_a : next_profile;\n",
         "  assign gate_profile = next_profile;\n"),
    ],
    "lane_snapshot": [
        ("lrp_ingress.sv",
         "  assign lane_snapshot = snapshots_i[lane_buffer_q];\n",
         "  assign lane_snapshot = snapshots_i[boundary_buffer_i];\n"),
    ],
    "gate_shifts": [
        ("lrp_shot.sv",
         "      shot_select[c] = gate_level[frame_q.shifts[c]];\n"
         "      next_select[c] = next_level_q[frame_q.shifts[c]];\n",
         "      shot_select[c] = gate_level[next_snapshot_i.shifts[c]];\n"
         "      next_select[c] = next_level_q[next_snapshot_i.shifts[c]];\n"),
    ],
    "count_level": [
        ("lrp_shot.sv",
         "  assign fired_bits = trigger ? slot_level : '0;\n",
         "  assign fired_bits = trigger ? level_after(slot_index_now) : '0;\n"),
    ],
    "lane_selection": [
        ("lrp_ingress.sv",
         "      lane_slot_q <= tag_now.slot;\n",
         "      lane_slot_q <= '0;\n"),
    ],
}


def plant(name, folder):
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    for job in ("cfgchain", "common"):
        shutil.copytree(os.path.join(ROOT, "formal", job), os.path.join(folder, "formal", job))
    for file, text, replacement in BUGS[name]:
        path = os.path.join(folder, "rtl", file)
        with open(path) as handle:
            source = handle.read()
        if source.count(text) != 1:
            raise SystemExit(f"{name}: the text to replace in {file} occurs "
                             f"{source.count(text)} times")
        with open(path, "w") as handle:
            handle.write(source.replace(text, replacement))


def prove(folder, timeout):
    """Return whether an assertion failed, and a note of where."""
    job = os.path.join(folder, "formal", "cfgchain")
    workdir = os.path.join(folder, "proof")
    try:
        result = subprocess.run(
            ["sby", "-f", "--prefix", workdir, "lrp_cfgchain.sby", "prove"], cwd=job,
            capture_output=True, text=True, timeout=timeout)
        log = result.stdout
    except subprocess.TimeoutExpired:
        return False, "timed out"
    status = "no status"
    status_file = workdir + "_prove/status"
    if os.path.exists(status_file):
        with open(status_file) as handle:
            status = handle.read().split()[0]
    failed = re.search(r"(basecase|induction): .*Assert failed in \S+ (\S+):(\d+)", log)
    if not failed:
        return False, status
    where = f"{status}, {failed.group(1)} fails at {failed.group(2)}:{failed.group(3)}"
    if failed.group(1) == "basecase":
        steps = re.findall(r"Checking assertions in step (\d+)", log[:log.find(failed.group(0))])
        if steps:
            where += f", step {steps[-1]}"
    return True, where


def simulate(folder, seed, timeout):
    """Return whether the testbench failed by its own check or watchdog, and its first failure."""
    build = os.path.join(folder, "sim")
    os.makedirs(build, exist_ok=True)
    files = os.path.join(folder, "formal", "cfgchain", "sim.f")
    try:
        command = os.environ["SIM"].split() + ["-F", files, "--top", "tb_lrp_cfgchain",
                                               "--seed", str(seed), f"+seed={seed}"]
        result = subprocess.run(command, cwd=build, capture_output=True, text=True,
                                timeout=timeout)
        log = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return False, "timed out"
    failed = re.search(r"FAIL tb_lrp_cfgchain (.*)", log)
    if failed:
        return True, f"FAIL {failed.group(1)}"
    return False, "PASS" if "PASS tb_lrp_cfgchain" in log else "no verdict"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("bugs", nargs="*", default=list(BUGS))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if not os.environ.get("SIM"):
        raise SystemExit("SIM, the simulator command, is not set")
    caught = 0
    for name in args.bugs:
        folder = os.path.abspath(os.path.join(args.build, name))
        plant(name, folder)
        start = time.time()
        proof_caught, proof = prove(folder, args.timeout)
        simulation_caught, simulation = simulate(folder, args.seed, args.timeout)
        print(f"{name}: proof {proof} ({time.time() - start:.0f} s); testbench {simulation}",
              flush=True)
        if proof_caught and simulation_caught:
            caught += 1
    print(f"{caught} of {len(args.bugs)} caught by both")
    return 0 if caught == len(args.bugs) else 1


if __name__ == "__main__":
    sys.exit(main())
