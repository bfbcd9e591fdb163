#!/usr/bin/env python3
import argparse
import glob
import os
import re
import subprocess
import sys

sys.dont_write_bytecode = True
import coverage
import run_tests

ROOT = run_tests.ROOT
KEY = ("f", "l", "n", "t", "o", "bin")


class SelectError(Exception):
    pass


def key_of(point):
    return tuple(point.get(name, "") for name in KEY)


# FULL RUN
def full_run(manifest, build, known_path):
    runs = os.path.join(build, "runs")
    results_path = os.path.join(runs, "results.txt")
    if not os.path.exists(results_path):
        raise SelectError(f"no results.txt in {runs}, so there is no full coverage run to select from")
    results = coverage.results_of(results_path)
    try:
        tests = run_tests.read_manifest(manifest)
    except run_tests.ListError as error:
        raise SelectError(f"manifest: {error}")
    simulated = [name for name, command in tests if any(coverage.sim_calls(command))]
    absent = [name for name in simulated if name not in results]
    if absent:
        raise SelectError(f"the coverage run in {build} did not run every test, missing: "
                          f"{' '.join(absent)}")
    try:
        known = run_tests.read_known(known_path, "verilator")
    except run_tests.KnownListError as error:
        raise SelectError(f"known-failure list: {error}")
    failed = [name for name in simulated if results[name] != "ok"]
    unexpected = [name for name in failed if name not in known]
    if unexpected:
        raise SelectError(f"tests failed in the full run: {' '.join(unexpected)}")
    return simulated, failed, runs


def read_record(build):
    # Start and commit as coverage.py wrote them when the full run began
    path = os.path.join(build, coverage.RECORD)
    if not os.path.exists(path):
        raise SelectError(f"no {coverage.RECORD} in {build}, so the full run's start and commit "
                          "are unknown")
    record = {}
    with open(path) as handle:
        for line in handle:
            for key in ("started", "commit", "local changes"):
                if line.startswith(key + " "):
                    record[key] = line[len(key) + 1:].strip()
    absent = [key for key in ("started", "commit", "local changes") if not record.get(key)]
    if absent:
        raise SelectError(f"{path} gives no {' and no '.join(absent)}")
    return record


def test_points(runs, name):
    points = {}
    for path in sorted(glob.glob(os.path.join(runs, name, "coverage", "*.dat"))):
        for point in coverage.read_points(path):
            kept = points.setdefault(key_of(point), dict(point, count=0))
            kept["count"] += point["count"]
    return points


def counted_keys(universe, exclusions_path):
    # The same split into counted and excluded points as the report of coverage.py
    points = list(universe.values())
    rtl = [point for point in points
           if point["f"].startswith("rtl" + os.sep) and point["t"] in ("line", "branch")]
    kept = coverage.apply_exclusions(rtl, coverage.read_exclusions(exclusions_path))
    user = [point for point in points if point["t"] in ("user", "covergroup")]
    counted = {key_of(point) for point in kept + user}
    excluded = {key_of(point) for point in rtl} - counted
    return counted, excluded


def totals(keys, universe, hit):
    figures = {"line": [0, 0], "branch": [0, 0], "cover": [0, 0]}
    for key in keys:
        point = universe[key]
        kinds = ("cover",) if point["t"] in ("user", "covergroup") else coverage.measures(point)
        for kind in kinds:
            figures[kind][0] += key in hit
            figures[kind][1] += 1
    return figures


def check_report(build, figures):
    # Counting from the per-test files must give the figures of the merged report
    path = os.path.join(build, "report.txt")
    if not os.path.exists(path):
        raise SelectError(f"no report.txt in {build}")
    with open(path) as handle:
        text = handle.read()
    total = re.search(r"^total\s+(\d+) / (\d+)\s+\S+%\s+(\d+) / (\d+)", text, re.M)
    cover = re.search(r"^cover points: (\d+) of (\d+) hit", text, re.M)
    if not total or not cover:
        raise SelectError(f"{path} has no total line or no cover point line")
    reported = {"line": [int(total.group(1)), int(total.group(2))],
                "branch": [int(total.group(3)), int(total.group(4))],
                "cover": [int(cover.group(1)), int(cover.group(2))]}
    if reported != figures:
        raise SelectError(f"the per-test data gives {figures}, the report of the full run {reported}")


def merged_sets(data, out, exclusions_path):
    subprocess.run(["verilator_coverage", "--write", out] + data, cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    universe = {key_of(point): point for point in coverage.read_points(out)}
    counted, excluded = counted_keys(universe, exclusions_path)
    return counted, excluded, {key for key in counted if universe[key]["count"] > 0}


# SELECTION
def read_cpu(path):
    # The CPU seconds of each test, the third field, because the wall time of a full run on a
    # shared machine follows the load more than the test
    cpu = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 3:
                    cpu[fields[0]] = float(fields[2])
    return cpu


def select(candidates, fixed, elements, seconds):
    chosen = list(fixed)
    reached = set().union(*(elements[name] for name in chosen))
    target = set().union(*elements.values())
    remaining = list(candidates)

    # Most new points per CPU second of the Verilator run first
    while reached != target:
        best = max(remaining, key=lambda name: (len(elements[name] - reached) / seconds[name],
                                                -seconds[name], name))
        if not elements[best] - reached:
            raise SelectError("no test adds the points still missing")
        chosen.append(best)
        reached |= elements[best]
        remaining.remove(best)

    # Drop a picked case that the others make redundant, the longest first
    for name in sorted((n for n in chosen if n not in fixed), key=lambda n: -seconds[n]):
        others = set().union(*(elements[n] for n in chosen if n != name))
        if others == target:
            chosen.remove(name)
    return chosen


def write_list(path, simulated, chosen, failed, figures, seconds, record):
    top = [name for name in simulated if name.startswith("top_")]
    picked = [name for name in chosen if name.startswith("top_")]
    lines = [
        "# Generated by make coverage-select (dv/scripts/coverage_select.py), do not edit.",
        f"# Full run: started {record['started']} on commit {record['commit']}"
        f"{' with local changes' if record['local changes'] == 'yes' else ''}, "
        f"{len(simulated)} tests.",
        f"# Full run coverage: lines {figures['line'][0]} of {figures['line'][1]}, branches "
        f"{figures['branch'][0]} of {figures['branch'][1]}, cover points {figures['cover'][0]} "
        f"of {figures['cover'][1]}.",
        f"# Selected: {len(chosen)} tests, {len(picked)} of the {len(top)} top-level cases, with "
        "the same covered points.",
        f"# CPU time of the tests in Verilator: {sum(seconds[n] for n in chosen):.0f} s selected, "
        f"{sum(seconds[n] for n in simulated):.0f} s in the full run.",
        "# make coverage runs the tests marked run and every test of the manifest not named here.",
    ]
    if failed:
        lines.append(f"# Failed in the full run as known issues, so always run: {' '.join(failed)}")
    width = max(len(name) for name in simulated)
    for name in simulated:
        lines.append(f"{'run' if name in chosen else 'skip':4s} {name:{width}s}".rstrip())
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("manifest")
    parser.add_argument("build", help="build folder of a coverage run of every test")
    parser.add_argument("out")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage_exclusions.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    args = parser.parse_args()
    try:
        simulated, failed, runs = full_run(args.manifest, args.build, args.known)
        record = read_record(args.build)

        per_test = {name: test_points(runs, name) for name in simulated}
        universe = {}
        for points in per_test.values():
            for key, point in points.items():
                universe.setdefault(key, dict(point, count=0))["count"] += point["count"]
        counted, excluded = counted_keys(universe, args.exclusions)
        hit = {key for key in counted if universe[key]["count"] > 0}
        figures = totals(counted, universe, hit)
        check_report(args.build, figures)

        # A test reaches a point, or merely carries it, which keeps the totals and exclusions
        elements = {}
        for name, points in per_test.items():
            elements[name] = ({("hit", key) for key, point in points.items()
                               if key in counted and point["count"] > 0}
                              | {("seen", key) for key in points if key in counted | excluded})

        times = read_cpu(os.path.join(runs, "times.txt"))
        absent = [name for name in simulated if name not in times]
        if absent:
            raise SelectError(f"no CPU time recorded for {' '.join(absent)}")
        seconds = {name: max(times[name], 1.0) for name in simulated}

        fixed = [name for name in simulated if not name.startswith("top_") or name in failed]
        candidates = [name for name in simulated if name not in fixed]
        chosen = select(candidates, fixed, elements, seconds)

        union = set().union(*(elements[name] for name in chosen))
        if union != set().union(*elements.values()):
            raise SelectError("the selection does not reach every point of the full run")
        # Again from the merge of the chosen tests' files against the full run's merge
        data = [path for name in chosen
                for path in glob.glob(os.path.join(runs, name, "coverage", "*.dat"))]
        selected = merged_sets(data, os.path.join(args.build, "selected.dat"), args.exclusions)
        full = merged_sets([os.path.join(args.build, "merged.dat")],
                           os.path.join(args.build, "full.dat"), args.exclusions)
        if selected != full or full[2] != hit:
            raise SelectError("the merged data of the selection differs from the full run's")

        write_list(args.out, simulated, chosen, failed, figures, seconds, record)
    except (SelectError, coverage.CoverageError) as error:
        print(f"FAIL coverage-select: {error}")
        return 1

    picked = [name for name in chosen if name.startswith("top_")]
    print(f"full run: lines {figures['line'][0]}/{figures['line'][1]}, branches "
          f"{figures['branch'][0]}/{figures['branch'][1]}, cover points "
          f"{figures['cover'][0]}/{figures['cover'][1]}")
    print(f"selected {len(chosen)} of {len(simulated)} tests, top-level cases: {' '.join(picked)}")
    print(f"summed test CPU time {sum(seconds[n] for n in chosen):.0f} s of "
          f"{sum(seconds[n] for n in simulated):.0f} s")
    print(f"the selection reaches exactly the covered points of the full run, written to "
          f"{args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
