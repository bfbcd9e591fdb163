#!/usr/bin/env python3
"""Run the test manifest in parallel and print one result line per test and a total."""
import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def read_manifest(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                name, command = line.split(None, 1)
                tests.append((name, command))
    return tests


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def run_one(name, command, build, timeout):
    folder = os.path.join(build, name)
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "run.log")
    env = dict(os.environ, TEST_DIR=folder, ROOT=ROOT)
    start = time.time()
    try:
        with open(log_path, "w") as log:
            # A runaway log is cut at 1 GB, which fails the test.
            proc = subprocess.run(["bash", "-c", f"ulimit -f 1048576; {command}"], cwd=ROOT, env=env, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed = code == 0 and "\nPASS " in "\n" + text and "\nFAIL" not in "\n" + text
    return name, passed, code, time.time() - start, log_path, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("manifest")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    tests = read_manifest(args.manifest)
    if args.only:
        tests = [t for t in tests if t[0] in args.only]
    known = read_known(args.known)
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, n, c, args.build, args.timeout) for n, c in tests]
        for future in concurrent.futures.as_completed(futures):
            name, ok, code, seconds, log_path, text = future.result()
            for line in text.splitlines():
                if line.startswith("TARGET "):
                    print(f"  {name}: {line}")
            if ok:
                passed += 1
                print(f"ok      {name} ({seconds:.0f} s)")
            elif name in known:
                known_failed += 1
                print(f"KNOWN   {name} ({seconds:.0f} s, exit {code}): {known[name]}")
            else:
                failed += 1
                print(f"FAILED  {name} ({seconds:.0f} s, exit {code}), log {os.path.relpath(log_path, ROOT)}")
                for line in text.splitlines()[-15:]:
                    print(f"    {line}")
    print(f"failures listed as known issues: {known_failed}, unexpected failures: {failed}")
    print(f"{passed} passed, {failed + known_failed} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
