#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test that must catch it."""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
from run_tests import KnownListError, ListError, read_known, read_times  # noqa: E402
from slots import Slots  # noqa: E402


def read_list(path):
    entries = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    key, _, reason = line.partition(" ")
                    entries[key] = reason.strip()
    return entries


KNOWN = os.path.join(ROOT, "dv", "known_failures.txt")
CAUGHT = os.path.join(ROOT, "dv", "mutants", "caught_by.txt")
CAUGHT_HEADER = ("# The test that killed each mutant, written by dv/mutants/run_mutants.py as caught_by.txt\n"
                 "# in its build folder. This copy is of a make mutants run, and the runner only puts\n"
                 "# that test first.\n")


def manifest_tests(unit, known_path=KNOWN):
    # Tests known to fail in the simulator already fail on the product and cannot catch
    # anything, so they are left out. A failure known only in another build does not count.
    known = read_known(known_path, "simulator")
    names = []
    with open(os.path.join(ROOT, "dv", "tests.txt")) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                name = line.split()[0]
                if (name == unit or name.startswith(unit + "_")) and name not in known:
                    names.append(name)
    return names


def locate(lines, row):
    """Line index of the row's old text: its recorded line, or else the nearest line that holds
    exactly that text, since edits elsewhere in the file move lines without changing them. Runs
    of white space compare as one, because reformatting realigns a line without changing it."""
    old = " ".join(row["old"].split())

    def holds(index):
        return " ".join(lines[index].split("//", 1)[0].split()) == old

    recorded = int(row["line"]) - 1
    if recorded < len(lines) and holds(recorded):
        return recorded
    matches = [index for index in range(len(lines)) if holds(index)]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - recorded))


def apply_mutant(lines, row):
    """Replace the row's line in place; False when no line holds the old text any more."""
    index = locate(lines, row)
    if index is None:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return True


def run_mutant(row, work, known_path):
    copy = os.path.join(work, f"m{row['id']}")
    # Tests of the proofs' harnesses read their file lists from formal/, and a missing list
    # would fail them in the copy and count as a kill.
    for part in ("rtl", "dv", "formal", "syn", "tools", "Makefile"):
        source = os.path.join(ROOT, part)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, part), ignore=shutil.ignore_patterns("build"))
        elif os.path.exists(source):
            shutil.copy(source, copy)
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    if not apply_mutant(lines, row):
        return row, "line gone", "", None
    with open(path, "w") as handle:
        handle.writelines(lines)
    tests = manifest_tests(row["test"], known_path)
    if not tests:
        return row, "no test", "", None
    build = subprocess.run(["slang", "--top", "lrp_top", "-F", "rtl/lrp.f"], cwd=copy,
                           capture_output=True, text=True)
    if build.returncode != 0:
        return row, "does not build", build.stdout[-2000:] + build.stderr[-2000:], None
    # The unit's tests run one at a time, and the first failure kills the mutant. The test that
    # caught the mutant in a recorded run goes first; the order changes no verdict.
    caught = read_list(CAUGHT).get(row["id"])
    if caught in tests:
        tests = [caught] + [test for test in tests if test != caught]
    verdict, output, killer = "survived", "", None
    for test in tests:
        result = subprocess.run([sys.executable, os.path.join(copy, "dv", "scripts", "run_tests.py"),
                                 os.path.join(copy, "dv", "tests.txt"), "--jobs", "1",
                                 "--timeout", "600", "--build", os.path.join(copy, "build"),
                                 "--known", "/dev/null", "--only", test],
                                capture_output=True, text=True)
        output = result.stdout
        if "exit timeout" in output:
            verdict = "timed out"
            break
        # Only the runner's own verdict on the test kills, so that a runner that could not read
        # its lists or write its files counts as a run that did not happen
        if result.returncode != 0:
            ran = any(line.startswith(f"FAILED  {test} (") for line in output.splitlines())
            verdict, killer = ("killed", test) if ran else ("could not run", None)
            break
    shutil.rmtree(copy, ignore_errors=True)
    return row, verdict, output, killer


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("build")
    parser.add_argument("--all", action="store_true", help="every row, not only units in CI")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--known", default=KNOWN)
    args = parser.parse_args()

    if not os.environ.get("SIM"):
        print("FAILED: SIM is not set; run through make")
        return 1
    with open(args.table) as handle:
        rows = list(csv.DictReader(handle))
    in_ci = read_list(os.path.join(ROOT, "dv", "mutants", "ci_units.txt"))
    waived = read_list(os.path.join(ROOT, "dv", "mutants", "waivers.txt"))
    equivalent = read_list(os.path.join(ROOT, "dv", "mutants", "equivalent.txt"))
    # A survivor listed as mutant_ID among the known failures is reported and counted as failed,
    # but, like a known failing test, does not fail the target
    try:
        known = read_known(args.known, "mutants")
    except KnownListError as error:
        print(f"FAILED: known-failure list: {error}")
        return 1
    if not args.all:
        rows = [r for r in rows if r["unit"] in in_ci]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    os.makedirs(args.build, exist_ok=True)
    work = tempfile.mkdtemp(dir=args.build)
    bad = 0
    known_bad = 0
    killed = 0
    caught_by = {}
    # Mutants of units with the longest tests first, since a survivor runs every one of them
    try:
        times = read_times()
    except ListError as error:
        print(f"FAILED: times file: {error}")
        return 1
    rows.sort(key=lambda r: -sum(times.get(name, 10)
                                 for name in manifest_tests(r["test"], args.known)))
    slots = Slots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(slots.run, 1, run_mutant, row, work, args.known) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, output, killer = future.result()
            label = f"mutant {row['id']:>2} {row['unit']:<8} {row['file']}:{row['line']}"
            if verdict == "killed":
                killed += 1
                caught_by[row["id"]] = killer
                print(f"ok      {label} killed by {killer}", flush=True)
            elif verdict == "survived" and row["id"] in equivalent:
                killed += 1
                print(f"ok      {label} survived, proved equivalent: {equivalent[row['id']]}")
            elif verdict == "survived" and row["id"] in waived:
                print(f"WAIVED  {label} survived: {waived[row['id']]}")
            elif verdict == "survived" and "mutant_" + row["id"] in known:
                known_bad += 1
                print(f"KNOWN   {label} survived: {known['mutant_' + row['id']]}")
            else:
                bad += 1
                print(f"FAILED  {label} {verdict}")
                for line in output.splitlines()[-10:]:
                    print(f"    {line}")
    shutil.rmtree(work, ignore_errors=True)
    with open(os.path.join(args.build, "caught_by.txt"), "w") as handle:
        handle.write(CAUGHT_HEADER)
        handle.writelines(f"{key} {caught_by[key]}\n" for key in sorted(caught_by, key=int))
    print(f"mutants: {killed} killed or proved equivalent of {len(rows)}")
    print(f"{killed} passed, {bad + known_bad} failed")
    return 1 if bad or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
