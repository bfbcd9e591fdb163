#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the product: prove_equivalent.py BUILD ID..

Each mutant is compared with the product on the module of its own file. The first two methods
compare the next-state and output functions with every register cut into a matched input and
output pair, which proves equivalence for every reachable state at once. The first proves the
whole module as one SAT problem, and the second each signal that both modules name on its own
cone. A mutant that changes a reset value fails that comparison by construction, so the third
method builds a miter of the two modules, starts both in reset and proves with PDR that no
output ever differs.
"""
import argparse
import concurrent.futures
import csv
import glob
import json
import os
import shutil
import subprocess
import sys

from run_mutants import apply_mutant
from slots import Slots

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TIMEOUT = 900
STRUCTURAL_TIMEOUT = 3600
COMBINATIONAL_TIMEOUT = 300

READ = """read_slang -DSYNTHESIS -I {rtl} {sources} --top {top}
prep -flatten -top {top}
memory_map
opt_clean
"""

COMBINATIONAL = """{gold}async2sync
dffunmap
splitnets -driver
autoname t:*dff* %x:+[Q]
expose -evert-dff
opt_clean
select -assert-none t:*dff*
rename {top} gold
design -stash gold
{gate}async2sync
dffunmap
splitnets -driver
autoname t:*dff* %x:+[Q]
expose -evert-dff
opt_clean
select -assert-none t:*dff*
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_outputs gold gate miter
hierarchy -top miter
opt -full
sat -verify -prove trigger 0 miter
"""

STRUCTURAL = """{gold}async2sync
opt_clean -purge
rename -enumerate -pattern gold_%
rename {top} gold
design -stash gold
{gate}async2sync
opt_clean -purge
rename -enumerate -pattern gate_%
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
"""

MITER = """{gold}rename {top} gold
design -stash gold
{gate}rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
async2sync
write_rtlil miter.il
write_json miter.json
"""

SBY = """[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil miter.il
read_verilog -formal harness.v
prep -top mutant_harness

[files]
miter.il
harness.v
"""


def run(command, folder, log, timeout=TIMEOUT):
    with open(os.path.join(folder, log), "w") as handle:
        try:
            return subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout"


def harness(folder):
    """Drive every miter input freely, with reset asserted in the first cycle."""
    with open(os.path.join(folder, "miter.json")) as handle:
        ports = json.load(handle)["modules"]["miter"]["ports"]
    inputs = [(name, len(port["bits"])) for name, port in ports.items()
              if port["direction"] == "input"]
    if "in_rst_ni" not in dict(inputs):
        return False
    lines = ["module mutant_harness ("]
    lines.append(",\n".join(f"    input wire [{width - 1}:0] {name}" for name, width in inputs))
    lines.append(");")
    lines.append("  miter u_miter (")
    lines.append(",\n".join(f"      .{name}({name})" for name, _ in inputs))
    lines.append("  );")
    lines.append("  always @* if ($initstate) assume (!in_rst_ni);")
    lines.append("endmodule")
    with open(os.path.join(folder, "harness.v"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return True


def prove(row, folder, sources, rtl):
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.readlines()
    if not apply_mutant(lines, row):
        return "line gone"
    mutated = os.path.join(folder, "mutant_" + os.path.basename(row["file"]))
    with open(mutated, "w") as handle:
        handle.writelines(lines)
    top = os.path.splitext(os.path.basename(row["file"]))[0]
    original = os.path.join(ROOT, row["file"])
    gold = READ.format(rtl=rtl, sources=" ".join(sources), top=top)
    gate = READ.format(rtl=rtl, top=top,
                       sources=" ".join(mutated if s == original else s for s in sources))

    with open(os.path.join(folder, "combinational.ys"), "w") as handle:
        handle.write(COMBINATIONAL.format(gold=gold, gate=gate, top=top))
    if run(["yosys", "-q", "-l", "combinational.log", "combinational.ys"], folder,
           "combinational.out", COMBINATIONAL_TIMEOUT) == 0:
        with open(os.path.join(folder, "combinational.log")) as handle:
            if "SAT proof finished - no model found: SUCCESS!" in handle.read():
                return "proved, next-state functions equal"
    log = os.path.join(folder, "combinational.log")
    decided = os.path.exists(log) and "model found: FAIL!" in open(log).read()

    # A large module can exceed the time limit as one SAT problem, so every signal of the same
    # name in both modules is then proved equal on its own cone, with registers matched by name.
    # These proofs are small but many, so they get a longer limit. A counterexample above
    # already refutes the same claim.
    if not decided:
        with open(os.path.join(folder, "structural.ys"), "w") as handle:
            handle.write(STRUCTURAL.format(gold=gold, gate=gate, top=top))
        if run(["yosys", "-q", "-l", "structural.log", "structural.ys"], folder,
               "structural.out", STRUCTURAL_TIMEOUT) == 0:
            with open(os.path.join(folder, "structural.log")) as handle:
                if "Equivalence successfully proven!" in handle.read():
                    return "proved, every matched signal equal"

    with open(os.path.join(folder, "miter.ys"), "w") as handle:
        handle.write(MITER.format(gold=gold, gate=gate, top=top))
    if run(["yosys", "-q", "miter.ys"], folder, "miter.log") != 0 or not harness(folder):
        return "not proved, miter failed"
    with open(os.path.join(folder, "sequential.sby"), "w") as handle:
        handle.write(SBY)
    code = run(["sby", "-f", "sequential.sby"], folder, "sequential.log")
    if code == 0:
        return "proved, no output differs from reset"
    return f"not proved, sequential proof ended with {code}"


def settle(mutant, row, build, sources, rtl):
    folder = os.path.join(build, f"mutant_{mutant}")
    os.makedirs(folder, exist_ok=True)
    # The sequential proof refuses to start over a previous run's folder
    shutil.rmtree(os.path.join(folder, "sequential"), ignore_errors=True)
    return prove(row, folder, sources, rtl)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_intermixed_args()
    build, ids = os.path.abspath(args.build), args.ids
    with open(os.path.join(ROOT, "dv", "mutants", "mutants.csv")) as handle:
        rows = {r["id"]: r for r in csv.DictReader(handle)}
    rtl = os.path.join(ROOT, "rtl")
    files = sorted(glob.glob(os.path.join(rtl, "*.sv")))
    packages = [f for f in files if f.endswith("_pkg.sv")]
    sources = packages + [f for f in files if f not in packages and not f.endswith("lrp_top.sv")]
    failed = 0
    slots = Slots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for mutant in ids:
            row = rows.get(mutant)
            if row is None:
                failed += 1
                print(f"FAILED mutant {mutant} is not in the table")
                continue
            futures[pool.submit(slots.run, 1, settle, mutant, row, build, sources, rtl)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict = future.result()
            proved = verdict.startswith("proved")
            failed += not proved
            verdict_label = "ok    " if proved else "FAILED"
            print(f"{verdict_label} mutant {row['id']} {row['file']}:{row['line']} {verdict}",
                  flush=True)
    print(f"{len(ids) - failed} passed, {failed} failed")
    return 1 if failed or not ids else 0


if __name__ == "__main__":
    sys.exit(main())
