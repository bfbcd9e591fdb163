import argparse
import collections
import os
import re
import shutil
import signal
import subprocess
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
ASSERT_FAILED = re.compile(r"(basecase|induction|engine_\d+): .*Assert failed in \S+ (\S+):(\d+)")

Check = collections.namedtuple("Check", "label caught note")


# COPY AND EDIT
def copy(folder, parts):
    shutil.rmtree(folder, ignore_errors=True)
    for part in parts:
        shutil.copytree(os.path.join(ROOT, part), os.path.join(folder, part))


def apply(name, folder, edits):
    for file, text, replacement in edits:
        path = os.path.join(folder, "rtl", file)
        with open(path) as handle:
            source = handle.read()
        if source.count(text) != 1:
            raise SystemExit(f"{name}: the text to replace in {file} occurs "
                             f"{source.count(text)} times")
        with open(path, "w") as handle:
            handle.write(source.replace(text, replacement))


# JOBS
def run(command, cwd, timeout):
    """Return the finished process, or None when it ran out of time."""
    # The job gets its own process group and the whole group is killed on a time-out, because
    # the solvers that sby starts would otherwise go on running
    with subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.PIPE,
                          text=True, start_new_session=True) as process:
        try:
            stdout, stderr = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            process.communicate()
            return None
    return subprocess.CompletedProcess(command, process.returncode, stdout, stderr)


def simulator():
    return os.environ["SIM"].split()


# VERDICTS
def prove(folder, job, script, task, timeout, sources=()):
    """Run one sby task and return whether an assertion failed, with a note of where."""
    workdir = os.path.join(folder, "proof")
    result = run(["sby", "-f", "--prefix", workdir, script, task], job, timeout)
    if result is None:
        return False, "timed out"
    status = "no status"
    status_file = f"{workdir}_{task}/status"
    if os.path.exists(status_file):
        with open(status_file, errors="replace") as handle:
            words = handle.read().split()
        status = words[0] if words else "empty status"
    log = result.stdout
    failed = ASSERT_FAILED.search(log)
    if not failed:
        return False, status
    step = "induction" if failed.group(1) == "induction" else "basecase"
    where = f"{status}, {step} fails at {failed.group(2)}:{failed.group(3)}"

    # Name the assertion from the first of the source folders that holds its file
    for source in sources:
        path = os.path.join(source, failed.group(2))
        if os.path.exists(path):
            with open(path) as handle:
                line = handle.read().splitlines()[int(failed.group(3)) - 1]
            check = re.search(r"assert \((\w+)\)", line)
            if check:
                where += f" ({check.group(1)})"
            break

    if step == "basecase":
        steps = re.findall(r"Checking assertions in step (\d+)", log[:log.find(failed.group(0))])
        if steps:
            where += f", step {steps[-1]}"
    return True, where


def testbench(arguments, cwd, timeout, top, cycle_ps=None, scopes=(), fail_line=True,
              error_lines=False):
    """Run the simulator and return whether the testbench failed, with its first failures.

    Only the testbench's own checks count: its assertions under the given scopes (with a nonzero
    exit), its ERROR lines when error_lines is set, and its FAIL line, which the cycle watchdog
    prints too. A time-out, a crash or a build error is never a catch."""
    os.makedirs(cwd, exist_ok=True)
    result = run(simulator() + arguments, cwd, timeout)
    if result is None:
        return False, "timed out"
    log = result.stdout + result.stderr

    # Assertions of each scope in turn, in the order they first fail
    for scope in scopes:
        first = {}
        for error in re.finditer(rf"ERROR: .*\[{top}\.{scope}\] assertion (\w+) failed\s*\n"
                                 r"\s*Time: (\d+)", log):
            first.setdefault(error.group(1), int(error.group(2)) // cycle_ps)
        if first and result.returncode != 0:
            return True, ", ".join(f"{name} fails at cycle {cycle}" for name, cycle in
                                   sorted(first.items(), key=lambda item: item[1])[:3])

    if error_lines:
        errors = [line.strip() for line in log.splitlines() if line.startswith("ERROR")]
        if errors:
            return True, errors[0]
    failed = re.search(rf"FAIL {top} (.*)", log)
    if fail_line and failed:
        return True, f"FAIL {failed.group(1)}"
    if f"PASS {top}" in log and result.returncode == 0:
        return False, "PASS"
    return False, f"no verdict (exit {result.returncode})"


def yosys_checks(script, cwd, timeout):
    """Run a yosys script and return whether one of its assertions failed."""
    result = run(["yosys", "-q", "-s", script], cwd, timeout)
    if result is None:
        return False, "timed out"
    if result.returncode == 0:
        return False, "PASS"
    failed = [line for line in (result.stdout + result.stderr).splitlines()
              if "Assertion failed" in line]
    return bool(failed), failed[0] if failed else f"no verdict (exit {result.returncode})"


# TABLE
def caught_by(checks, needed):
    if needed is None:
        return any(check.caught for check in checks)
    return all(any(check.label == label and check.caught for check in checks)
               for label in needed)


def main(bugs, parts, run_checks, needed=None, summary="caught", timeout=900, options=None):
    """Plant each bug in its own copy, run its checks and print one line per bug.

    run_checks(folder, args) returns a list of Check. A bug is caught when every check named in
    needed caught it, or any check when needed is None. The exit status is 0 only when every
    bug was caught."""
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("bugs", nargs="*", default=list(bugs))
    parser.add_argument("--timeout", type=int, default=timeout)
    if options:
        options(parser)
    args = parser.parse_intermixed_args()
    unknown = [name for name in args.bugs if name not in bugs]
    if unknown:
        parser.error(f"no such bug: {' '.join(unknown)}")
    if not os.environ.get("SIM"):
        raise SystemExit("SIM, the simulator command, is not set")

    caught = 0
    for name in args.bugs:
        folder = os.path.abspath(os.path.join(args.build, name))
        copy(folder, parts)
        apply(name, folder, bugs[name])
        start = time.time()
        checks = run_checks(folder, args)
        found = caught_by(checks, needed)
        notes = "; ".join(f"{check.label} {check.note}" for check in checks)
        print(f"{name}: {'caught' if found else 'MISSED'} ({time.time() - start:.0f} s); {notes}",
              flush=True)
        caught += found
    print(f"{caught} of {len(args.bugs)} {summary}")
    return 0 if caught == len(args.bugs) else 1
