#!/usr/bin/env python3
"""Print the log of each CI step in the order make ci gives, a table of their times and the
summed count."""
import os
import re
import sys

from run_tests import ListError, read_lines

COUNT = re.compile(r"^(\d+) passed, (\d+) failed\b")
CLOCK = re.compile(r"(\d+)m([\d.]+)s")
STEP = re.compile(r"[\w-]+")


class StatusError(Exception):
    pass


def cpu_seconds(lines):
    """User and system time of the step's processes, from the shell's times line of its children,
    which follows the line of the shell itself."""
    if len(lines) < 3:
        return None
    clocks = CLOCK.findall(lines[2])
    if len(clocks) != 2:
        return None
    return sum(int(minutes) * 60 + float(seconds) for minutes, seconds in clocks)


def read_status(path):
    """Exit, start, end and CPU seconds of a step from its status file."""
    try:
        lines = read_lines(path)
    except ListError as error:
        raise StatusError(str(error))
    if not lines:
        raise StatusError(f"{path} is empty")
    # The shell's times lines follow, and a file without them was cut while it was written
    if len(lines) < 3 or not lines[-1].endswith("\n"):
        raise StatusError(f"{path} is cut short")
    try:
        status, start, end = (int(word) for word in lines[0].split())
    except ValueError:
        raise StatusError(f"{path} has no exit, start and end on its first line: "
                          f"{lines[0].strip()[:40]!r}")
    return status, start, end, cpu_seconds(lines)


def read_steps(folder):
    """Steps in the order of make ci, and what is wrong with the list if it is damaged.

    A damaged list could leave steps out, so every step that left a log or a status file in the
    folder is taken instead."""
    path = os.path.join(folder, "steps")
    try:
        lines = read_lines(path)
        if not lines or not lines[-1].endswith("\n"):
            raise ListError(f"{path} is empty or cut short")
        steps = " ".join(lines).split()
        if not all(STEP.fullmatch(step) for step in steps):
            raise ListError(f"{path} holds a word that is no step name")
        return steps, None
    except ListError as error:
        names = os.listdir(folder) if os.path.isdir(folder) else []
        steps = sorted({os.path.splitext(name)[0] for name in names
                        if os.path.splitext(name)[1] in (".log", ".status")})
        return steps, f"steps list: {error}"


def main():
    folder = sys.argv[1]
    steps, list_fault = read_steps(folder)
    rows = []
    passed = failed = 0
    broken = []
    for step in steps:
        log_path = os.path.join(folder, f"{step}.log")
        status_path = os.path.join(folder, f"{step}.status")
        text = ""
        if os.path.exists(log_path):
            with open(log_path, errors="replace") as handle:
                text = handle.read()
        print(f"## {step}")
        print(text.rstrip("\n"))
        print()
        status = start = end = cpu = None
        fault = "no status, did not end"
        if os.path.exists(status_path):
            try:
                status, start, end, cpu = read_status(status_path)
            except StatusError as error:
                fault = f"status file {error}"
        counts = [COUNT.match(line) for line in text.splitlines()]
        counts = [match for match in counts if match]
        step_passed, step_failed = (int(counts[-1].group(1)), int(counts[-1].group(2))) if counts \
            else (0, 0)
        # A step that failed without counting a failure, or that never ended, counts as one
        if status != 0 and not step_failed:
            step_failed = 1
        if status != 0:
            broken.append(step if status is not None else f"{step} ({fault})")
        passed += step_passed
        failed += step_failed
        rows.append((step, status, start, end, cpu, step_passed, step_failed))

    ended = [row for row in rows if row[2] is not None]
    print(f"{'step':16s} {'exit':>4s} {'start':>6s} {'time':>6s} {'CPU':>7s} {'passed':>7s} "
          f"{'failed':>7s}")
    first = min((row[2] for row in ended), default=0)
    for step, status, start, end, cpu, step_passed, step_failed in rows:
        cpu_text = "-" if cpu is None else f"{cpu:.0f}s"
        if start is None:
            print(f"{step:16s} {'-':>4s} {'-':>6s} {'-':>6s} {cpu_text:>7s} {step_passed:7d} "
                  f"{step_failed:7d}")
        else:
            print(f"{step:16s} {status:4d} {start - first:5d}s {end - start:5d}s {cpu_text:>7s} "
                  f"{step_passed:7d} {step_failed:7d}")
    if ended:
        print(f"wall time {max(row[3] for row in ended) - first} s, CPU time "
              f"{sum(row[4] or 0 for row in ended):.0f} s, on {len(os.sched_getaffinity(0))} cores")
    for step in broken:
        print(f"FAILED step {step}")
    if list_fault:
        print(f"FAILED {list_fault}")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if broken or list_fault else 0


if __name__ == "__main__":
    sys.exit(main())
