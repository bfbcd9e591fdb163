#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the product with eqy: prove_equivalent.py BUILD ID.."""
import csv
import glob
import os
import subprocess
import sys

from run_mutants import apply_mutant

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

JOB = """[gold]
read_slang -DSYNTHESIS -I {rtl} {gold} --top {top}
prep -top {top}
memory_map
async2sync

[gate]
read_slang -DSYNTHESIS -I {rtl} {gate} --top {top}
prep -top {top}
memory_map
async2sync

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""


def main():
    build, ids = os.path.abspath(sys.argv[1]), sys.argv[2:]
    with open(os.path.join(ROOT, "dv", "mutants", "mutants.csv")) as handle:
        rows = {r["id"]: r for r in csv.DictReader(handle)}
    rtl = os.path.join(ROOT, "rtl")
    sources = sorted(glob.glob(os.path.join(rtl, "*.sv")))
    packages = [s for s in sources if s.endswith("_pkg.sv")]
    others = [s for s in sources if not s.endswith("_pkg.sv") and not s.endswith("lrp_top.sv")]
    failed = 0
    for mutant in ids:
        row = rows[mutant]
        folder = os.path.join(build, f"mutant_{mutant}")
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = handle.readlines()
        number = int(row["line"])
        if not apply_mutant(lines, row):
            failed += 1
            print(f"FAILED mutant {mutant} {row['file']}:{number} line gone")
            continue
        mutated = os.path.join(folder, os.path.basename(row["file"]))
        with open(mutated, "w") as handle:
            handle.writelines(lines)
        top = os.path.splitext(os.path.basename(row["file"]))[0]
        gold = packages + others
        gate = [mutated if s == os.path.join(ROOT, row["file"]) else s for s in gold]
        job = os.path.join(folder, "equiv.eqy")
        with open(job, "w") as handle:
            handle.write(JOB.format(rtl=rtl, gold=" ".join(gold), gate=" ".join(gate), top=top))
        result = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=folder, capture_output=True,
                                text=True, timeout=1800)
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
        failed += not proved
        print(f"{'ok    ' if proved else 'FAILED'} mutant {mutant} {row['file']}:{number} "
              f"{'proved equivalent' if proved else 'not proved'}")
    print(f"{len(ids) - failed} passed, {failed} failed")
    return 1 if failed or not ids else 0


if __name__ == "__main__":
    sys.exit(main())
