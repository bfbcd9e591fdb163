#!/usr/bin/env python3
import argparse
import concurrent.futures
import functools
import glob
import os
import re
import shlex
import subprocess
import sys
import time

sys.dont_write_bytecode = True
import run_tests
from slots import Slots

ROOT = run_tests.ROOT
SCRIPT = os.path.abspath(__file__)
RTL_LIST = os.path.join(ROOT, "rtl", "lrp.f")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
SHELL_OPERATORS = {"&&", "||", ";", "|", "&"}


class CoverageError(Exception):
    pass


# SIMULATOR COMMAND LINE
def parse_sim_args(tokens):
    options = {"list": None, "top": None, "seed": "1", "timescale": None, "plusargs": []}
    index = 0
    while index < len(tokens) and not tokens[index].startswith(("-", "+")):
        index += 1
    while index < len(tokens):
        token = tokens[index]
        if token.startswith("+"):
            options["plusargs"].append(token)
            index += 1
            continue
        if token not in ("-F", "--top", "--seed", "--timescale") or index + 1 >= len(tokens):
            raise CoverageError(f"simulator option {token!r} has no Verilator equivalent here")
        key = {"-F": "list", "--top": "top", "--seed": "seed", "--timescale": "timescale"}[token]
        options[key] = tokens[index + 1]
        index += 2
    if not options["list"] or not options["top"]:
        raise CoverageError("simulator command without -F <list> and --top <module>")
    return options


def top_sim_tokens():
    # The simulator's run options (SIM_RUN_OPTS) set its threads and mean nothing to a build
    tokens = shlex.split(os.environ["SIM_CMD"])
    extra = shlex.split(os.environ.get("SIM_RUN_OPTS", ""))
    for index in range(len(tokens) - len(extra) + 1):
        if extra and tokens[index:index + len(extra)] == extra:
            return tokens[:index] + tokens[index + len(extra):]
    return tokens


def sim_calls(command):
    lexer = shlex.shlex(command, posix=True, punctuation_chars=True)
    lexer.whitespace_split = True
    tokens = list(lexer)
    calls = []
    for index, token in enumerate(tokens):
        if token in ("$SIM", "${SIM}"):
            end = index + 1
            while end < len(tokens) and tokens[end] not in SHELL_OPERATORS:
                end += 1
            calls.append(parse_sim_args(tokens[index + 1:end]))
    return calls, any(token.endswith("run_case.sh") for token in tokens)


# VERILATOR BUILDS
def collect_benches(tests):
    calls = []
    for name, command in tests:
        unit_calls, top_level = sim_calls(command)
        calls += unit_calls
        if top_level and not os.environ.get("SIM_CMD"):
            raise CoverageError(f"{name} runs the top-level runner, but SIM_CMD is not set")
        if top_level:
            calls.insert(0, parse_sim_args(top_sim_tokens()))
    benches = {}
    for call in calls:
        bench = (call["list"], call["timescale"])
        if benches.setdefault(call["top"], bench) != bench:
            raise CoverageError(f"{call['top']} is built from two different file lists")
    return benches


# C++ optimization of each testbench build, where it differs from the default -Os. The register
# and DMA unit testbenches are long sequential programs: gcc spent 25 and 15 minutes of CPU on
# them at -Os against 5 and 10 unoptimized, and on the DMA testbench more than 33 minutes at
# -O1, so both are built unoptimized, where each of their tests runs for seconds to two
# minutes. Other unit testbenches took up to a third less to build at -O1 and ran about as
# fast. The top-level testbench keeps -Os, because its cases run for minutes.
BENCH_OPTIMIZATION = {"tb_lrp_regs": "-O0", "tb_lrp_out": "-O0"}
UNIT_OPTIMIZATION = "-O1"


def build_bench(top, bench, obj_root, jobs, top_bench=None):
    file_list, timescale = bench
    obj = os.path.join(obj_root, top)
    # Keep case statements out of decision trees and split long functions, because gcc took
    # 15 minutes on one such tree at -Os. The coverage points stay the same.
    command = ["verilator", "--binary", "--timing", "--assert", "--coverage-line",
               "--coverage-user", "-Wno-fatal", "-fno-case", "--output-split-cfuncs", "1000",
               "-j", str(jobs), "--top-module", top, "-F", file_list, "-Mdir", obj]
    if timescale:
        command += ["--timescale", timescale]
    level = BENCH_OPTIMIZATION.get(top, UNIT_OPTIMIZATION if top != top_bench else None)
    if level:
        command += ["-MAKEFLAGS", f"OPT_FAST={level}", "-MAKEFLAGS", f"OPT_GLOBAL={level}"]
    os.makedirs(obj, exist_ok=True)
    with open(os.path.join(obj, "build.log"), "w") as log:
        code, seconds, cpu = run_tests.run_timed(command, BUILD_TIMEOUT, cwd=ROOT, stdout=log,
                                                 stderr=subprocess.STDOUT)
    binary = os.path.join(obj, "V" + top)
    if code != 0 or not os.path.exists(binary):
        # A binary left from an earlier build must not run in place of this one
        if os.path.exists(binary):
            os.remove(binary)
        raise CoverageError(f"Verilator build of {top} failed, log {obj}/build.log")
    return top, seconds, cpu


# SIMULATOR STAND-IN
def run_binary(obj_root, tokens):
    try:
        options = parse_sim_args(tokens)
    except CoverageError as error:
        print(f"FAIL {error}")
        return 2
    binary = os.path.join(obj_root, options["top"], "V" + options["top"])
    if not os.path.exists(binary) or not os.environ.get("TEST_DIR"):
        print(f"FAIL no Verilator build of {options['top']} or no TEST_DIR")
        return 2
    folder = os.path.join(os.path.abspath(os.environ["TEST_DIR"]), "coverage")
    os.makedirs(folder, exist_ok=True)
    data = os.path.join(folder, f"{options['top']}.{os.getpid()}.dat")
    arguments = [binary, "+verilator+seed+" + options["seed"],
                 "+verilator+coverage+file+" + data] + options["plusargs"]
    os.execv(binary, arguments)


# COVERAGE DATA
def read_points(path):
    points = {}
    with open(path, errors="replace") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)\s*$", line)
            if not match:
                if line.startswith("#") or not line.strip():
                    continue
                raise CoverageError(f"unparsed line in {path}: {line.strip()}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            # One point per source location, whatever the instance or parameter set
            fields["f"] = os.path.relpath(os.path.normpath(os.path.join(ROOT, fields["f"])), ROOT)
            fields["page"] = fields.get("page", "").split("__", 1)[0]
            fields.pop("h", None)
            key = tuple(fields.get(k, "") for k in ("f", "l", "n", "t", "o", "bin"))
            points.setdefault(key, dict(fields, count=0))["count"] += int(match.group(2))
    return list(points.values())


def rtl_files():
    files = []
    with open(RTL_LIST) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line and not line.startswith(("+", "-")):
                files.append(os.path.relpath(os.path.join(os.path.dirname(RTL_LIST), line), ROOT))
    return files


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 4 or not all(fields):
                raise CoverageError(f"{path}:{number}: expected file | kind | source text | reason")
            exclusions.append({"file": fields[0], "kind": fields[1], "text": fields[2],
                               "reason": fields[3], "where": f"{path}:{number}", "used": 0,
                               "hits": 0})
    return exclusions


@functools.lru_cache(maxsize=None)
def source_lines(path):
    with open(os.path.join(ROOT, path), errors="replace") as handle:
        return handle.read().splitlines()


def apply_exclusions(points, exclusions):
    for exclusion in exclusions:
        lines = [number for number, text in enumerate(source_lines(exclusion["file"]), 1)
                 if exclusion["text"] in text]
        if len(lines) != 1:
            raise CoverageError(f"{exclusion['where']}: the source text matches {len(lines)} "
                                f"lines of {exclusion['file']}, not exactly one")
        exclusion["line"] = str(lines[0])
    kept = []
    for point in points:
        for exclusion in exclusions:
            if (point["f"] == exclusion["file"] and point["l"] == exclusion["line"]
                    and exclusion["kind"] in (point["o"], "all")):
                exclusion["used"] += 1
                exclusion["hits"] += point["count"]
                break
        else:
            kept.append(point)
    for exclusion in exclusions:
        if not exclusion["used"]:
            raise CoverageError(f"{exclusion['where']}: no coverage point matches")
    return kept


def write_points(path, points):
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for point in points:
            key = "".join(f"\x01{k}\x02{v}" for k, v in point.items() if k != "count")
            handle.write(f"C '{key}' {point['count']}\n")


def tool_summary(path):
    text = subprocess.run(["verilator_coverage", "--report", "summary", path], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    summary = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)", text, re.M)
        if not match:
            raise CoverageError(f"verilator_coverage summary has no {kind} figure")
        summary[kind] = (int(match.group(1)), int(match.group(2)))
    return summary


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    if not total:
        return f"{'-':>18s}"
    return f"{hit:>5d} / {total:<5d} {percent(hit, total):5.1f}%"


def measures(point):
    # Verilator files case items as line points, but each is a branch arm as well
    if point["t"] == "line" and point["o"] == "case":
        return ("line", "branch")
    return (point["t"],)


def report(points, user_points, files, exclusions, out):
    problems = []
    table = {path: {"line": [0, 0], "branch": [0, 0]} for path in files}
    for point in points:
        row = table.setdefault(point["f"], {"line": [0, 0], "branch": [0, 0]})
        for kind in measures(point):
            row[kind][0] += point["count"] > 0
            row[kind][1] += 1
    totals = {kind: [sum(row[kind][i] for row in table.values()) for i in (0, 1)]
              for kind in ("line", "branch")}

    lines = [f"{'file':24s} {'lines':>18s}   {'branches':>18s}"]
    for path in sorted(table):
        row = table[path]
        name = os.path.basename(path)
        lines.append(f"{name:24s} {figure(*row['line'])}   {figure(*row['branch'])}")
        if not row["line"][1] and not row["branch"][1]:
            if any(re.match(r"\s*(always\w*|initial)\b", text) for text in source_lines(path)):
                problems.append(f"{path} has procedural blocks but no coverage points")
    lines.append(f"{'total':24s} {figure(*totals['line'])}   {figure(*totals['branch'])}")
    lines.append(f"targets: lines {LINE_TARGET:.0f}%, branches {BRANCH_TARGET:.0f}%")
    lines.append(f"exclusions applied: {sum(e['used'] for e in exclusions)} points from "
                 f"{len(exclusions)} entries")

    lines.append("")
    lines.append("exclusions (file:line kind points reason)")
    for exclusion in exclusions:
        lines.append(f"  {exclusion['file']}:{exclusion['line']} {exclusion['kind']} "
                     f"{exclusion['used']} {exclusion['reason']}")
        if exclusion["hits"]:
            problems.append(f"{exclusion['where']}: the excluded point was reached "
                            f"{exclusion['hits']} times, so its reason does not hold")

    lines.append("")
    lines.append(f"cover points: {sum(p['count'] > 0 for p in user_points)} of "
                 f"{len(user_points)} hit")
    for point in sorted(user_points, key=lambda p: (p["f"], int(p["l"]))):
        name = point.get("o") or point.get("bin", "")
        lines.append(f"  {point['f']}:{point['l']} {point['t']} {name} {point['count']}")
    if not user_points:
        problems.append("no cover points in the design or the testbenches")
    elif any(point["count"] == 0 for point in user_points):
        problems.append("cover points never hit")

    lines.append("")
    lines.append("uncovered points (file:line type/kind source)")
    for point in sorted((p for p in points if p["count"] == 0),
                        key=lambda p: (p["f"], int(p["l"]), int(p.get("n") or 0))):
        text = source_lines(point["f"])[int(point["l"]) - 1].strip()
        lines.append(f"  {point['f']}:{point['l']} {point['t']}/{point['o']} {text}")

    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    separator = lines.index("")
    print("\n".join(lines[:separator]))
    if not totals["line"][1] or not totals["branch"][1]:
        problems.append("no line or branch points in the RTL")
    if percent(*totals["line"]) < LINE_TARGET:
        problems.append(f"line coverage below {LINE_TARGET:.0f}%")
    if percent(*totals["branch"]) < BRANCH_TARGET:
        problems.append(f"branch coverage below {BRANCH_TARGET:.0f}%")
    return totals, problems


# MAIN FLOW
def bench_tops(command):
    calls, top_level = sim_calls(command)
    tops = {call["top"] for call in calls}
    if top_level and not os.environ.get("SIM_CMD"):
        raise CoverageError("a test runs the top-level runner, but SIM_CMD is not set")
    if top_level:
        tops.add(parse_sim_args(top_sim_tokens())["top"])
    return tops


def stand_in(obj_root):
    command = f"{sys.executable} {SCRIPT} sim {obj_root}"
    os.environ["SIM"] = command
    if os.environ.get("SIM_CMD"):
        top_call = parse_sim_args(top_sim_tokens())
        os.environ["SIM_CMD"] = (f"{command} -F {top_call['list']} --top {top_call['top']} "
                                 "--seed {seed}")
        # Verilator would randomize the testbench too, so the top level starts from zeros here.
        os.environ["SIM_XINIT_ARGS"] = "+verilator+rand+reset+0"


# Each testbench's tests become ready when its build is done, and the ready jobs start longest
# first. A failed build fails the target, while the other testbenches still run and are reported.
BUILD_SECONDS = 150  # assumed for a unit testbench build, which no file records
BUILD_TIMEOUT = 3600


def build_and_run(tests, obj_root, runs, jobs, timeout):
    benches = collect_benches(tests)
    needs = {name: bench_tops(command) for name, command in tests}
    top_level = os.environ.get("SIM_CMD")
    top_bench = parse_sim_args(top_sim_tokens())["top"] if top_level else None
    try:
        times = run_tests.read_times()
    except run_tests.ListError as error:
        raise CoverageError(f"times file: {error}")
    commands = dict(tests)
    stand_in(obj_root)
    for name, _ in tests:
        for stale in glob.glob(os.path.join(runs, name, "coverage", "*.dat")):
            os.remove(stale)

    slots = Slots(jobs)
    ready = [(float("inf") if top == top_bench else BUILD_SECONDS, "build", top)
             for top in benches]
    built, problems, results, pending, seconds_taken = {}, [], {}, {}, {}
    cpu_taken = {}
    waiting = dict(needs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while ready or pending:
            ready.sort(key=lambda job: -job[0])
            while ready and len(pending) < jobs:
                _, kind, job = ready.pop(0)
                if kind == "build":
                    # Only the top-level build, which the longest tests wait for, takes two slots,
                    # and only where there are four or more. A job that waits for a second slot
                    # loses the race for free slots to the jobs that need one, and on two cores it
                    # held one slot idle until every other runner had ended.
                    threads = 2 if job == top_bench and jobs >= 4 else 1
                    future = pool.submit(slots.run, threads, build_bench, job, benches[job],
                                         obj_root, threads, top_bench)
                else:
                    future = pool.submit(slots.run, 1, run_tests.run_one, job, commands[job],
                                         runs, timeout)
                pending[future] = (kind, job)
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, job = pending.pop(future)
                if kind == "build":
                    try:
                        _, seconds, cpu = future.result()
                        built[job] = True
                        cpu_taken["build " + job] = cpu
                        print(f"built   {job} ({seconds:.0f} s, CPU {cpu:.0f} s)", flush=True)
                    except CoverageError as error:
                        built[job] = False
                        print(f"FAILED  {error}", flush=True)
                        problems.append(str(error))
                    continue
                name, passed, code, seconds, log_path, text, cpu = future.result()
                results[name] = "ok" if passed else "FAILED"
                seconds_taken[name] = seconds
                cpu_taken[name] = cpu
                if passed:
                    print(f"ok      {name} ({seconds:.0f} s)", flush=True)
                else:
                    print(f"FAILED  {name} ({seconds:.0f} s, exit {code}), log {log_path}")
                    for line in text.splitlines()[-10:]:
                        print(f"    {line}")
            for name, tops in list(waiting.items()):
                if not all(top in built for top in tops):
                    continue
                del waiting[name]
                if all(built[top] for top in tops):
                    ready.append((run_tests.expected_seconds(name, commands[name], times), "test",
                                  name))
                else:
                    results[name] = "FAILED"
                    print(f"FAILED  {name} not run, its testbench did not build")
    with open(os.path.join(runs, "results.txt"), "w") as handle:
        handle.writelines(f"{name} {results.get(name, 'FAILED')}\n" for name, _ in tests)
    with open(os.path.join(runs, "times.txt"), "w") as handle:
        handle.writelines(f"{name} {seconds:.0f} {cpu_taken[name]:.0f}\n"
                          for name, seconds in seconds_taken.items())
    print(f"CPU time of the builds and tests: {sum(cpu_taken.values()):.0f} s", flush=True)
    return problems


def results_of(path):
    try:
        lines = run_tests.read_lines(path)
    except run_tests.ListError as error:
        raise CoverageError(str(error))
    results = {}
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if not fields:
            continue
        if len(fields) != 2 or not line.endswith("\n"):
            raise CoverageError(f"{path}:{number} is not a test name and a verdict")
        results[fields[0]] = fields[1]
    return results


def read_results(runs, tests):
    results = {}
    path = os.path.join(runs, "results.txt")
    if os.path.exists(path):
        results = results_of(path)
    return [name for name, _ in tests if results.get(name) != "ok"]


def measure(tests, build, runs, exclusions_path, known):
    data = []
    missing = []
    for name, command in tests:
        files = sorted(glob.glob(os.path.join(runs, name, "coverage", "*.dat")))
        data += files
        if any(sim_calls(command)) and not files and name not in known:
            missing.append(name)
    if not data:
        raise CoverageError("no coverage data was written")
    merged = os.path.join(build, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)

    points = read_points(merged)
    exclusions = read_exclusions(exclusions_path)
    user_points = [point for point in points if point["t"] in ("user", "covergroup")]
    rtl_points = [point for point in points
                  if point["f"].startswith("rtl" + os.sep) and point["t"] in ("line", "branch")]
    kept = apply_exclusions(rtl_points, exclusions)
    filtered = os.path.join(build, "rtl.dat")
    write_points(filtered, kept)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(build, "annotated"),
                    "--annotate-min", "1", filtered], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)

    totals, problems = report(kept, user_points, rtl_files(), exclusions,
                              os.path.join(build, "report.txt"))
    summary = tool_summary(filtered)
    cases = [point for point in kept if point["t"] == "line" and point["o"] == "case"]
    expected = {"line": totals["line"],
                "branch": [totals["branch"][0] - sum(p["count"] > 0 for p in cases),
                           totals["branch"][1] - len(cases)]}
    for kind in ("line", "branch"):
        if tuple(expected[kind]) != summary[kind]:
            problems.append(f"{kind} points {expected[kind]} differ from verilator_coverage "
                            f"{summary[kind]}")
    if missing:
        problems.append(f"tests wrote no coverage data: {' '.join(missing)}")
    return problems


# RUN RECORD
# The start and commit of a run, which make coverage-select puts in the header of its list
RECORD = "run.txt"


def write_record(build, start):
    lines = [f"started {time.strftime('%Y-%m-%d %H:%M', time.gmtime(start))} UTC"]
    head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, capture_output=True,
                          text=True)
    if head.returncode == 0:
        # Changes of the design, the testbenches and the cases, not of the runners
        dirty = subprocess.run(["git", "status", "--porcelain", "--untracked-files=no", "--",
                                "rtl", "dv", "formal", ":!dv/scripts", ":!dv/coverage_tests.txt"],
                               cwd=ROOT, capture_output=True, text=True).stdout.strip()
        lines.append(f"commit {head.stdout.strip()}")
        lines.append(f"local changes {'yes' if dirty else 'no'}")
    with open(os.path.join(build, RECORD), "w") as handle:
        handle.write("\n".join(lines) + "\n")


# SELECTION
def read_selection(path, tests):
    selection = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#"):
                print(line.rstrip("\n"))
                continue
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2 or fields[0] not in ("run", "skip"):
                raise CoverageError(f"{path}:{number}: expected run or skip and a test name")
            selection[fields[1]] = fields[0]
    names = {name for name, _ in tests}
    unknown = [name for name in selection if name not in names]
    if unknown:
        raise CoverageError(f"{path} names tests that the manifest lacks, run make coverage-select: "
                            f"{' '.join(unknown)}")
    return selection


def apply_selection(path, tests, simulated):
    selection = read_selection(path, tests)
    left_out = [name for name in simulated if selection.get(name) == "skip"]
    new = [name for name in simulated if name not in selection]
    if left_out:
        print(f"left out by the selection, judged in make test: {' '.join(left_out)}")
    if new:
        print(f"not in the selection's full run, so run here: {' '.join(new)}")
    return [test for test in tests if test[0] not in left_out]


def run_all(args):
    start = time.time()
    # Read before any build, so that a bad list fails at once
    try:
        known = run_tests.read_known(args.known, "verilator")
    except run_tests.KnownListError as error:
        raise CoverageError(f"known-failure list: {error}")
    build = os.path.abspath(args.build)
    obj_root = os.path.join(build, "obj")
    runs = os.path.join(build, "runs")
    try:
        tests = run_tests.read_manifest(args.manifest)
    except run_tests.ListError as error:
        raise CoverageError(f"manifest: {error}")
    if args.list:
        simulated = [name for name, command in tests if bench_tops(command)]
        tests = apply_selection(args.list, tests, simulated)
    if args.only:
        tests = [test for test in tests if test[0] in args.only]
    # A test that starts no simulator writes no coverage data and would only repeat the
    # verdict that make test gives on the same program
    unsimulated = [name for name, command in tests if not bench_tops(command)]
    tests = [test for test in tests if test[0] not in unsimulated]
    if unsimulated:
        print(f"left to make test, no simulator: {' '.join(unsimulated)}")
    if not tests:
        raise CoverageError("no tests selected from the manifest")

    build_problems = []
    if not args.report_only:
        os.makedirs(runs, exist_ok=True)
        write_record(build, start)
        build_problems = build_and_run(tests, obj_root, runs, args.jobs, args.timeout)
        print(f"builds and tests done after {time.time() - start:.0f} s")
    problems = build_problems + measure(tests, build, runs, args.exclusions, known)
    failed = read_results(runs, tests)
    # A failure listed for the Verilator build is reported but does not fail the target
    listed = [name for name in failed if name in known]
    unexpected = [name for name in failed if name not in known]
    if listed:
        print(f"known issues that failed, their data included only if written: {' '.join(listed)}")
    if unexpected:
        problems.append(f"tests failed or not run: {' '.join(unexpected)}")

    print(f"report {os.path.join(build, 'report.txt')}, annotated sources "
          f"{os.path.join(build, 'annotated')}")
    print(f"wall time {time.time() - start:.0f} s with {args.jobs} jobs")
    for problem in problems:
        print(f"FAIL coverage: {problem}")
    print(f"{len(tests) - len(failed)} passed, {len(failed)} failed")
    return 1 if problems else 0


def main():
    if sys.argv[1:2] == ["sim"]:
        return run_binary(sys.argv[2], sys.argv[3:])
    parser = argparse.ArgumentParser()
    parser.add_argument("manifest")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage_exclusions.txt"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--list", help="selection of make coverage-select")
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    parser.add_argument("--report-only", action="store_true")
    args = parser.parse_args()
    try:
        return run_all(args)
    except CoverageError as error:
        print(f"FAIL coverage: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
