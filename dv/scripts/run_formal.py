#!/usr/bin/env python3
"""Run every SymbiYosys job under a folder; only a PASS of every task passes."""
import glob
import os
import subprocess
import sys
import time

# Solver processes of one job at a time, the share of the machine that a proof run may take.
PARALLEL = 2
JOB_TIMEOUT = 900


def main():
    folder, build = sys.argv[1], os.path.abspath(sys.argv[2])
    os.makedirs(build, exist_ok=True)
    jobs = sorted(glob.glob(os.path.join(folder, "*", "*.sby")))
    passed = failed = 0
    total_start = time.time()
    for job in jobs:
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
            with open(status_file) as handle:
                words = handle.read().split()
            statuses[task] = words[0] if words else "UNKNOWN"
        summary = [line for line in (stdout or "").splitlines()
                   if "DONE" in line or "summary" in line]
        ok = returncode == 0 and statuses and all(s == "PASS" for s in statuses.values())
        if ok:
            passed += 1
        else:
            failed += 1
        verdict = "ok    " if ok else "FAILED"
        timed_out = " timed out" if returncode is None else ""
        print(f"{verdict} {name} ({time.time() - start:.0f} s{timed_out}) {statuses}")
        for line in summary[-6:]:
            print(f"    {line.strip()}")
    print(f"{passed} passed, {failed} failed in {time.time() - total_start:.0f} s")
    return 1 if failed or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
