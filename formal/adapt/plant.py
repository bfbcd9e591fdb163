#!/usr/bin/env python3
"""Apply each deliberate test bug to a copy of the RTL, then run the AUTO table proof, its
testbench and the unit testbench."""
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
BUGS = {
    # Apply the results of the frame one back, at the next boundary.
    "next_boundary": [
        ("lrp_adapt.sv",
         "            unique case (staged_q[boundary_buffer_i][c])\n",
         "            unique case (staged_q[~boundary_buffer_i][c])\n"),
    ],
    # Apply results staged under an ID older than the last seeding.
    "older_id": [
        ("lrp_adapt.sv",
         "staged_profile == 1'(p) && staged_current && ran == entry &&",
         "staged_profile == 1'(p) && ran == entry &&"),
    ],
    # Keep a buffer's results after its boundary, so a later boundary applies them again.
    "applied_twice": [
        ("lrp_adapt.sv",
         "        for (int c = 0; c < Channels; c++) begin\n"
         "          staged_q[boundary_buffer_i][c] <= ResultNone;\n"
         "        end\n",
         ""),
    ],
    # Seed only after reset, never on a new ID.
    "no_reseed": [
        ("lrp_adapt.sv",
         "  assign seed = !seeded_q || adapt_next_i.cfg_id != seed_id_q;\n",
         "  assign seed = !seeded_q;\n"),
    ],
    # Apply a result whose frame ran another shift than the entry.
    "stale_shift": [
        ("lrp_adapt.sv",
         "staged_profile == 1'(p) && staged_current && ran == entry &&",
         "staged_profile == 1'(p) && staged_current &&"),
    ],
}


def plant(name, folder):
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    for part in (("formal", "adapt"), ("dv", "unit", "adapt"), ("dv", "common")):
        shutil.copytree(os.path.join(ROOT, *part), os.path.join(folder, *part))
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
    job = os.path.join(folder, "formal", "adapt")
    workdir = os.path.join(folder, "proof")
    try:
        result = subprocess.run(
            ["sby", "-f", "--prefix", workdir, "lrp_adapt.sby", task], cwd=job,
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


def run(command, cwd, timeout):
    try:
        result = subprocess.run(command, cwd=cwd, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return None, "timed out"
    return result.returncode, result.stdout + result.stderr


def harness(folder, seed, timeout):
    """Return whether an assertion stopped the proof's testbench, and its first failures."""
    build = os.path.join(folder, "sim")
    os.makedirs(build, exist_ok=True)
    files = os.path.join(folder, "formal", "adapt", "sim.f")
    code, log = run(os.environ["SIM"].split() + ["-F", files, "--top", "tb_lrp_adapt_formal",
                                                  "--seed", str(seed), f"+seed={seed}"],
                    build, timeout)
    if code is None:
        return False, log
    first = {}
    for error in re.finditer(r"ERROR: .*\[tb_lrp_adapt_formal\.[\w.]+\] assertion (\w+) "
                             r"failed\s*\n\s*Time: (\d+)", log):
        first.setdefault(error.group(1), int(error.group(2)) // CYCLE_PS)
    if first and code != 0:
        return True, ", ".join(f"{name} fails at cycle {cycle}"
                               for name, cycle in sorted(first.items(), key=lambda x: x[1])[:3])
    if "PASS tb_lrp_adapt_formal" in log and code == 0:
        return False, "PASS"
    return False, f"no verdict (exit {code})"


def unit(folder, seed, timeout):
    """Return whether the unit testbench failed on the model's vectors."""
    vectors = os.path.join(folder, "vectors")
    code, log = run([sys.executable, os.path.join(folder, "dv", "unit", "adapt", "model.py"),
                     "--seed", str(seed), "--out", vectors], folder, timeout)
    if code != 0:
        return False, f"model failed (exit {code})"
    code, log = run(os.environ["SIM"].split() + ["-F", "dv/unit/adapt/files.f", "--top",
                                                  "tb_lrp_adapt", "--seed", str(seed),
                                                  f"+vectors={vectors}"], folder, timeout)
    if code is None:
        return False, log
    failed = re.search(r"FAIL tb_lrp_adapt (\d+ errors in \d+ checks)", log)
    if failed:
        return True, failed.group(1)
    if "PASS tb_lrp_adapt" in log and code == 0:
        return False, "PASS"
    return False, f"no verdict (exit {code})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("bugs", nargs="*", default=list(BUGS))
    parser.add_argument("--task", default="prove_ch2")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_intermixed_args()
    if not os.environ.get("SIM"):
        raise SystemExit("SIM, the simulator command, is not set")
    caught = 0
    for name in args.bugs:
        folder = os.path.abspath(os.path.join(args.build, name))
        plant(name, folder)
        start = time.time()
        proof_caught, proof = prove(folder, args.task, args.timeout)
        trace_caught, trace = prove(folder, "bmc", args.timeout)
        proof += f"; from reset {trace}"
        proof_caught = proof_caught and trace_caught
        harness_caught, harness_note = harness(folder, args.seed, args.timeout)
        unit_caught, unit_note = unit(folder, args.seed, args.timeout)
        print(f"{name}: proof {proof} ({time.time() - start:.0f} s); proof testbench "
              f"{harness_note}; unit testbench {unit_note}", flush=True)
        if proof_caught and harness_caught:
            caught += 1
    print(f"{caught} of {len(args.bugs)} caught by the proof and its testbench")
    return 0 if caught == len(args.bugs) else 1


if __name__ == "__main__":
    sys.exit(main())
