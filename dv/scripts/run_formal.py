#!/usr/bin/env python3
"""Run every SymbiYosys job under a folder; only a PASS of every task passes."""
import argparse
import concurrent.futures
import glob
import os
import subprocess
import sys
import time

from slots import Slots

# Solver processes of one job, each holding a slot. A job that waits for a second slot beside
# jobs that need one loses the race for each slot that comes free, and under make -j the proofs
# then waited for the end of the simulations, so each job runs its tasks one after the other.
PARALLEL = 1
# The packer's element task took 919 s of wall time on a loaded machine against about 400 s of
# CPU, so the limit leaves room for a shared core. A job past it still fails.
JOB_TIMEOUT = 1800


def run_job(job, build):
    name = os.path.splitext(os.path.basename(job))[0]
    workdir = os.path.join(build, name)
    start = time.time()
    try:
        result = subprocess.run(
            ["sby", "-f", "-j", str(PARALLEL), "--prefix", workdir, os.path.basename(job)],
            cwd=os.path.dirname(job), capture_output=True, text=True, timeout=JOB_TIMEOUT)
        returncode, stdout = result.returncode, result.stdout
    except subprocess.TimeoutExpired as expired:
        returncode = None
        stdout = expired.stdout.decode() if isinstance(expired.stdout, bytes) else ""
    statuses = {}
    for status_file in glob.glob(workdir + "_*/status"):
        task = os.path.basename(os.path.dirname(status_file))
        with open(status_file, errors="replace") as handle:
            words = handle.read().split()
        statuses[task] = words[0] if words else "UNKNOWN"
    summary = [line for line in (stdout or "").splitlines()
               if "DONE" in line or "summary" in line]
    ok = returncode == 0 and statuses and all(s == "PASS" for s in statuses.values())
    return name, ok, returncode, time.time() - start, statuses, summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    jobs = sorted(glob.glob(os.path.join(args.folder, "*", "*.sby")))
    passed = failed = 0
    total_start = time.time()
    slots = Slots(args.jobs)
    workers = max(1, args.jobs // PARALLEL)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(slots.run, PARALLEL, run_job, job, build) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, ok, returncode, seconds, statuses, summary = future.result()
            if ok:
                passed += 1
            else:
                failed += 1
            verdict = "ok    " if ok else "FAILED"
            timed_out = " timed out" if returncode is None else ""
            print(f"{verdict} {name} ({seconds:.0f} s{timed_out}) {statuses}", flush=True)
            for line in summary[-6:]:
                print(f"    {line.strip()}")
    print(f"{passed} passed, {failed} failed in {time.time() - total_start:.0f} s")
    return 1 if failed or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
