#!/usr/bin/env python3
"""Run the test manifest in parallel and print one result line per test and a total."""
import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time

from slots import Slots

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


class ListError(Exception):
    pass


def read_lines(path):
    """Lines of a list, failing on the NUL bytes or broken text that a full disk can leave."""
    try:
        with open(path, "rb") as handle:
            data = handle.read()
    except OSError as error:
        raise ListError(f"{path} cannot be read: {error.strerror}")
    if b"\0" in data:
        number = data.count(b"\n", 0, data.index(b"\0")) + 1
        raise ListError(f"{path}:{number} holds NUL bytes")
    try:
        text = data.decode()
    except UnicodeDecodeError as error:
        number = data.count(b"\n", 0, error.start) + 1
        raise ListError(f"{path}:{number} is not UTF-8 text")
    return text.splitlines(keepends=True)


def read_manifest(path):
    tests = []
    lines = read_lines(path)
    for number, line in enumerate(lines, 1):
        # A last line without its newline was cut, and its command may be cut with it
        if not line.endswith("\n"):
            raise ListError(f"{path}:{number} is cut short")
        line = line.split("#", 1)[0].strip()
        if line:
            fields = line.split(None, 1)
            if len(fields) < 2:
                raise ListError(f"{path}:{number} names {fields[0]} without a command")
            tests.append(tuple(fields))
    if not tests:
        raise ListError(f"{path} names no test")
    return tests


# Builds that a known failure can concern: the simulator of make test and make test-four-state,
# the Verilator build of make coverage and make coverage-select, and the mutant runner's verdict
# on a surviving row (mutant_ID)
SCOPES = ("simulator", "verilator", "mutants")


class KnownListError(ListError):
    pass


def read_known(path, scope):
    """Name and reason of each entry of the known-failure list that concerns the given build.

    Every line is checked, whatever the build asked for, so that a malformed line or a build
    that no runner knows fails each runner rather than being passed over."""
    if scope not in SCOPES:
        raise KnownListError(f"no build named {scope}")
    known = {}
    if not os.path.exists(path):
        return known
    seen = set()
    try:
        lines = read_lines(path)
    except ListError as error:
        raise KnownListError(str(error))
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            raise KnownListError(f"{path}:{number} needs a name, its builds and a reason")
        name, builds, reason = fields
        builds = builds.split(",")
        unknown = [word for word in builds if word not in SCOPES]
        if unknown:
            raise KnownListError(f"{path}:{number} names a build that no runner knows: "
                                 f"{' '.join(unknown)} (known: {' '.join(SCOPES)})")
        # A mutant row has a verdict only in the mutant runner, and a test none there
        if name.startswith("mutant_") and builds != ["mutants"]:
            raise KnownListError(f"{path}:{number} gives a mutant row a build other than mutants")
        if not name.startswith("mutant_") and "mutants" in builds:
            raise KnownListError(f"{path}:{number} gives a test the build mutants, which "
                                 "judges mutant rows only")
        for build in builds:
            if (name, build) in seen:
                raise KnownListError(f"{path}:{number} lists {name} for {build} again")
            seen.add((name, build))
            if build == scope:
                known[name] = reason.strip()
    return known


TIMES = os.path.join(ROOT, "dv", "scripts", "test_times.txt")
TIMES_HEADER = ("# Seconds per test of one run, written by dv/scripts/run_tests.py as times.txt in its\n"
                "# build folder: name, wall seconds, CPU seconds. test_times.txt is the file of a\n"
                "# make test run, and the runners only order their jobs by its wall seconds.\n")
# Seconds assumed for a test missing from the times file, by kind: a top-level case, a model
# program, a unit test that generates vectors, any other test
DEFAULT_SECONDS = (120, 60, 10, 5)


def read_times(path=TIMES):
    times = {}
    if not os.path.exists(path):
        return times
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split("#", 1)[0].split()
        if len(fields) >= 2:
            try:
                times[fields[0]] = float(fields[1])
            except ValueError:
                raise ListError(f"{path}:{number} gives {fields[1][:20]!r} as seconds")
    return times


def expected_seconds(name, command, times):
    if name in times:
        return times[name]
    if "run_case.sh" in command:
        return DEFAULT_SECONDS[0]
    if "$SIM" not in command:
        return DEFAULT_SECONDS[1]
    return DEFAULT_SECONDS[2] if "&&" in command else DEFAULT_SECONDS[3]


def longest_first(tests, times=None):
    """Order by the seconds of a recorded run, longest first, so that no long test starts last."""
    times = read_times() if times is None else times
    return sorted(tests, key=lambda test: -expected_seconds(test[0], test[1], times))


def run_timed(command, timeout, **options):
    """Run a command and return its exit code (or "timeout"), wall seconds and CPU seconds.

    The CPU time is the user and system time of the command and every process it waited for,
    so it hardly depends on the load of the machine, unlike the wall time."""
    start = time.time()
    proc = subprocess.Popen(command, **options)
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            proc.returncode = os.waitstatus_to_exitcode(status)
            code = proc.returncode
            break
        if time.time() - start > timeout:
            proc.kill()
            _, _, usage = os.wait4(proc.pid, 0)
            proc.returncode = -9
            code = "timeout"
            break
        time.sleep(0.2)
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def run_one(name, command, build, timeout):
    folder = os.path.join(build, name)
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "run.log")
    env = dict(os.environ, TEST_DIR=folder, ROOT=ROOT)
    with open(log_path, "w") as log:
        # A runaway log is cut at 1 GB, which fails the test.
        code, seconds, cpu = run_timed(["bash", "-c", f"ulimit -f 1048576; {command}"], timeout,
                                       cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT)
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed = code == 0 and "\nPASS " in "\n" + text and "\nFAIL" not in "\n" + text
    return name, passed, code, seconds, log_path, text, cpu


def not_started(message):
    print(f"FAILED  {message}")
    print("0 passed, 1 failed")
    return 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("manifest")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--require", action="store_true",
                        help="fail when a name of --only is not in the manifest")
    args = parser.parse_args()

    try:
        tests = read_manifest(args.manifest)
    except ListError as error:
        return not_started(f"manifest: {error}")
    if args.require:
        missing = sorted(set(args.only or []) - {name for name, _ in tests})
        if missing or not args.only:
            return not_started(f"not in the manifest: {' '.join(missing) or 'no test named'}")
    if args.only:
        tests = [t for t in tests if t[0] in args.only]
    try:
        known = read_known(args.known, "simulator")
    except KnownListError as error:
        return not_started(f"known-failure list: {error}")
    try:
        times = read_times()
    except ListError as error:
        return not_started(f"times file: {error}")
    passed = failed = known_failed = 0
    slots = Slots(args.jobs)
    seconds_taken, cpu_taken = {}, {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(slots.run, 1, run_one, n, c, args.build, args.timeout)
                   for n, c in longest_first(tests, times)]
        for future in concurrent.futures.as_completed(futures):
            name, ok, code, seconds, log_path, text, cpu = future.result()
            seconds_taken[name] = seconds
            cpu_taken[name] = cpu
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
    os.makedirs(args.build, exist_ok=True)
    with open(os.path.join(args.build, "times.txt"), "w") as handle:
        handle.write(TIMES_HEADER)
        handle.writelines(f"{name} {seconds_taken[name]:.0f} {cpu_taken[name]:.0f}\n"
                          for name, _ in tests)
    print(f"CPU time of the tests: {sum(cpu_taken.values()):.0f} s")
    print(f"failures listed as known issues: {known_failed}, unexpected failures: {failed}")
    print(f"{passed} passed, {failed + known_failed} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
