#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the product: prove_equivalent.py BUILD ID..

Each mutant is compared with the product on the module of its own file, with every register cut
into a matched input and output pair for the first three methods.

A mutant of a combinational line (a continuous assign, or a line of an always_comb block, at
module level) is first compared only on the signals that its statement or block assigns, each
as a function of the cut registers and the inputs. Every other signal keeps its driver and is
the same function of the cut registers, the inputs and these signals, which makes equal
signals here mean equal next-state and output functions. A later statement of the block can
read an intermediate value of the mutated signal, so every signal of the block is proved and
not only the line's left-hand side. The method fails, and never passes, when it cannot parse
an assignment of the block, finds a latch, or does not find each signal once in both netlists.

The second method proves the next-state and output functions of the whole module equal as one
SAT problem, which covers every reachable state at once, and the third proves each signal that
both modules name on its own cone. A mutant that changes a reset value fails that comparison by
construction. The fourth method then claims that every register of the two copies is equal, the
flags that equivalent.txt pairs with a valid register only where that valid bit is set, and
every output too, and proves the claim by k-induction from reset. Registers without reset start
with the same contents in both copies. The last method builds a miter of the two modules,
starts both in reset and proves with PDR that no output ever differs.
"""
import argparse
import concurrent.futures
import csv
import glob
import json
import os
import re
import shutil
import subprocess
import sys

from run_mutants import apply_mutant, locate
from slots import Slots

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TIMEOUT = 900
STRUCTURAL_TIMEOUT = 3600
COMBINATIONAL_TIMEOUT = 300
ASSIGNED_TIMEOUT = 300
CORRESPONDENCE_TIMEOUT = 300
METHODS = ("assigned", "combinational", "structural", "correspondence", "sequential")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.txt")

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

# The named signals are exposed before splitnets, which leaves ports whole
ASSIGNED_SIDE = """{read}async2sync
dffunmap
select -assert-none t:$*latch* t:$_DLATCH*
{checks}select -set wanted {signals}
expose @wanted
splitnets -driver
autoname t:*dff* %x:+[Q]
expose -evert-dff
opt_clean
select -assert-none t:*dff*
delete -output o:* @wanted %d
opt_clean -purge
rename {top} {name}
design -stash {name}
"""

ASSIGNED = """{gold}{gate}design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_outputs gold gate miter
hierarchy -top miter
{outputs}opt -full
sat -verify -prove trigger 0 -show-ports miter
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

# Every register wire becomes an output, so the harness can compare the two copies' states.
# Async reset is synchronized after the expose, which leaves each exposed wire showing its
# reset value while reset is asserted, and flip-flops without one are marked first.
CORRESPONDENCE_SIDE = """{read}setattr -set product_port 1 x:*
select -set state t:$*dff* %co:+[Q] w:* %i
setattr -set unreset 1 t:$*dff* t:$adff* %d t:$aldff* %d t:$dffsr* %d
expose @state
async2sync
opt_clean
rename {top} {name}
write_rtlil {name}.il
write_json {name}.json
"""

CORRESPONDENCE_SBY = """[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_rtlil gold.il
read_rtlil gate.il
read_verilog -formal correspondence.v
prep -top mutant_harness

[files]
gold.il
gate.il
correspondence.v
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


def yosys_script(folder, name, script, timeout):
    """Writes and runs NAME.ys with its log in NAME.log; returns the exit code and the log's text."""
    log = os.path.join(folder, f"{name}.log")
    if os.path.exists(log):
        os.remove(log)
    with open(os.path.join(folder, f"{name}.ys"), "w") as handle:
        handle.write(script)
    code = run(["yosys", "-q", "-l", f"{name}.log", f"{name}.ys"], folder, f"{name}.out", timeout)
    return code, open(log).read() if os.path.exists(log) else ""


IDENTIFIER = r"[A-Za-z_]\w*"
LVALUE = re.compile(rf"({IDENTIFIER})(?:\s*\[[^\[\]]*\]|\s*\.\s*{IDENTIFIER})*\s*$")
OPERATOR = re.compile(r"===|!==|==|!=|<<<=|>>>=|<<=|>>=|<=|>=|[-+*/%&|^]=|\+\+|--|=")
LOCAL = re.compile(r"\b(?:int|integer|logic|bit|byte|shortint|longint|reg|var|genvar)\b"
                   rf"(?:\s+(?:signed|unsigned))?(?:\s*\[[^\[\]]*\])*\s*({IDENTIFIER})")
BOUNDARY = re.compile(r"(?:\A|;|\)|:|\bbegin|\bend|\belse)\s*$")
KEYWORD = re.compile(r"\b(begin|end|always_comb|always_ff|always_latch|always|initial|final|"
                     r"function|endfunction|task|endtask|generate|endgenerate)\b")


def uncomment(text):
    """Blank out comments and strings, keeping every offset and line break."""
    def blank(match):
        return re.sub(r"[^\n]", " ", match.group(0))
    return re.sub(r"//[^\n]*|/\*.*?\*/|\"(?:\\.|[^\"\\])*\"", blank, text, flags=re.S)


def block_outputs(body):
    """Signals and locals assigned in an always_comb body, or None when a statement is unclear."""
    locals_ = set(LOCAL.findall(body))
    signals = set()
    for match in OPERATOR.finditer(body):
        operator = match.group(0)
        if operator in ("==", "===", "!=", "!==", ">="):
            continue
        before = body[:match.start()]
        target = LVALUE.search(before)
        if operator in ("++", "--"):
            after = re.match(rf"\s*({IDENTIFIER})", body[match.end():])
            if target is None and after is None:
                return None
            signals.add((target or after).group(1))
            continue
        head = before[:target.start()] if target else ""
        if operator == "<=":
            # A nonblocking assignment here is not handled, a comparison is skipped
            if target and BOUNDARY.search(head):
                return None
            continue
        if target is None:
            return None
        name = target.group(1)
        if name in locals_:
            continue
        if not BOUNDARY.search(head):
            return None
        signals.add(name)
    return signals - locals_, locals_


def assigned_signals(lines, index):
    """Signals to prove for a mutated combinational line, with names that must not be wires.

    None when the line is not a continuous assign at module level or a line of an always_comb
    block at module level, or when any assignment involved cannot be parsed.
    """
    text = uncomment("".join(lines))
    start = sum(len(line) for line in lines[:index])
    end = start + len(lines[index])
    own = LVALUE.search(text[start:end].split("=")[0].replace("assign", " ", 1))
    if own is None or "=" not in text[start:end]:
        return None

    # ENCLOSING BLOCK
    frames, nested, owner, mark = [], 0, None, None
    for match in KEYWORD.finditer(text):
        word = match.group(1)
        if mark is None and match.start() >= end:
            mark = (list(frames), nested)
        if word in ("function", "task", "generate"):
            nested += 1
        elif word in ("endfunction", "endtask", "endgenerate"):
            nested -= 1
        elif word.startswith("always") or word in ("initial", "final"):
            owner = (word, match.end())
        elif word == "begin":
            comb = owner and owner[0] == "always_comb" and not text[owner[1]:match.start()].strip()
            frames.append((comb and not frames and not nested, match.end()))
            owner = None
        elif word == "end" and frames:
            comb, opened = frames.pop()
            if comb and opened <= start and match.start() >= end:
                outputs = block_outputs(text[opened:match.start()])
                if outputs is None or own.group(1) not in outputs[0]:
                    return None
                return outputs
    frames, nested = mark or (frames, nested)
    if frames or nested:
        return None
    if not re.match(r"\s*assign\b", text[start:end]):
        return None

    # One assign can hold several assignments, and each would need its own proof
    statement = text[start:text.find(";", start) + 1]
    if not statement.endswith(";") or \
            [m.group(0) for m in OPERATOR.finditer(statement)].count("=") != 1:
        return None
    return {own.group(1)}, set()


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


def read_gated(path=EQUIVALENT):
    """Flag and valid register pairs of each row, from the braces after its id."""
    gated = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"(\d+)\s+\{([^}]*)\}", line)
            if match:
                gated[match.group(1)] = [tuple(pair.split(":")) for pair in match.group(2).split()]
    return gated


def correspondence_harness(folder, gated):
    """Compare every port and register of the two copies; None when the copies do not match."""
    sides = {}
    for name in ("gold", "gate"):
        with open(os.path.join(folder, f"{name}.json")) as handle:
            sides[name] = json.load(handle)["modules"][name]

    def ports(module):
        result = {}
        for port, value in module["ports"].items():
            attributes = module["netnames"].get(port, {}).get("attributes", {})
            result[port] = (value["direction"], len(value["bits"]), "product_port" in attributes)
        return result

    def unreset(module):
        bits = set()
        for cell in module["cells"].values():
            if "unreset" in cell.get("attributes", {}):
                bits.update(cell["connections"]["Q"])
        return bits

    def driven(module):
        bits = {b for value in module["ports"].values() if value["direction"] == "input"
                for b in value["bits"]}
        for cell in module["cells"].values():
            for port, connected in cell["connections"].items():
                if cell["port_directions"].get(port) == "output":
                    bits.update(connected)
        return bits

    gold, gate = ports(sides["gold"]), ports(sides["gate"])
    if gold != gate or any(len(pair) != 2 for pair in gated):
        return None
    flags = dict(gated)
    for flag, valid in gated:
        if flag not in gold or valid not in gold or gold[flag][1] != gold[valid][1] or \
                gold[flag][2] or gold[flag][0] != "output":
            return None
    known = {name: driven(sides[name]) for name in sides}
    free = {name: unreset(sides[name]) for name in sides}

    # An exposed register bit that optimization left without a driver is free in each copy,
    # so it is not compared. Product ports are always compared in full.
    def compared(port, bit):
        if gold[port][2]:
            return True
        return all(isinstance(sides[name]["ports"][port]["bits"][bit], str) or
                   sides[name]["ports"][port]["bits"][bit] in known[name] for name in sides)

    def escape(port):
        return "\\" + port + " "

    inputs = [(port, value[1]) for port, value in gold.items() if value[0] == "input"]
    outputs = [(port, value[1]) for port, value in gold.items() if value[0] == "output"]
    index = {port: number for number, (port, _) in enumerate(outputs)}
    lines = ["module mutant_harness ("]
    lines.append(",\n".join(f"    input wire [{width - 1}:0] {escape(port)}"
                            for port, width in inputs))
    lines.append(");")
    for number, (_, width) in enumerate(outputs):
        lines.append(f"  wire [{width - 1}:0] gold_{number}, gate_{number};")
    for name in ("gold", "gate"):
        connections = [f"      .{escape(port)}({escape(port)})" for port, _ in inputs]
        connections += [f"      .{escape(port)}({name}_{number})"
                        for number, (port, _) in enumerate(outputs)]
        lines.append(f"  {name} u_{name} (\n" + ",\n".join(connections) + "\n  );")
    checked = 0
    for number, (port, width) in enumerate(outputs):
        bits = [bit for bit in range(width) if compared(port, bit)]
        if port in flags:
            valid = index[flags[port]]
            for bit in bits:
                lines.append(f"  always @* if (gold_{valid}[{bit}]) "
                             f"assert (gold_{number}[{bit}] == gate_{number}[{bit}]);")
        elif len(bits) == width:
            lines.append(f"  always @* assert (gold_{number} == gate_{number});")
        else:
            for bit in bits:
                lines.append(f"  always @* assert (gold_{number}[{bit}] == gate_{number}[{bit}]);")
        checked += len(bits)
        # Registers without reset may start with any contents, but the same in both copies
        for bit in range(width):
            if all(sides[name]["ports"][port]["bits"][bit] in free[name] for name in sides):
                lines.append(f"  always @* if ($initstate) "
                             f"assume (gold_{number}[{bit}] == gate_{number}[{bit}]);")
    lines.append("  always @* if ($initstate) assume (!rst_ni);")
    lines.append("endmodule")
    if "rst_ni" not in dict(inputs) or not checked:
        return None
    with open(os.path.join(folder, "correspondence.v"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return checked


def prove_correspondence(folder, gold, gate, top, gated):
    """Prove by k-induction that every register pair stays equal; a verdict."""
    for read, name in ((gold, "gold"), (gate, "gate")):
        code, _ = yosys_script(folder, f"correspondence_{name}",
                               CORRESPONDENCE_SIDE.format(read=read, top=top, name=name),
                               CORRESPONDENCE_TIMEOUT)
        if code != 0:
            return "not proved, register correspondence netlist failed"
    if correspondence_harness(folder, gated) is None:
        return "not proved, registers of the two copies do not match"
    shutil.rmtree(os.path.join(folder, "correspondence"), ignore_errors=True)
    with open(os.path.join(folder, "correspondence.sby"), "w") as handle:
        handle.write(CORRESPONDENCE_SBY)
    code = run(["sby", "-f", "correspondence.sby"], folder, "correspondence.log",
               CORRESPONDENCE_TIMEOUT)
    with open(os.path.join(folder, "correspondence.log")) as handle:
        text = handle.read()
    if code == 0 and "successful proof by k-induction" in text and "DONE (PASS" in text:
        flags = " ".join(flag for flag, _ in gated)
        gated_note = f" ({flags} under their valid bits)" if flags else ""
        return "proved, registers correspond" + gated_note
    if "returned FAIL for basecase" in text:
        return "not proved, registers differ after reset"
    if "returned FAIL for induction" in text:
        return "not proved, register correspondence is not inductive"
    return f"not proved, register correspondence ended with {code}"


def prove_assigned(signals, folder, gold, gate, top):
    """Prove the signals that a combinational mutant can reach directly; a verdict, or None."""
    wanted, locals_ = signals
    checks = "".join(f"select -assert-count 1 w:{name}\n" for name in sorted(wanted))
    checks += "".join(f"select -assert-none w:{name}\n" for name in sorted(locals_))
    selection = " ".join(f"w:{name}" for name in sorted(wanted))
    # A miter without the wanted outputs would prove nothing, so their ports are counted
    outputs = f"select -assert-count {2 * len(wanted)} miter/o:* miter/o:trigger %d\n"
    outputs += "".join(f"select -assert-count 1 miter/o:{side}_{name}\n"
                       for name in sorted(wanted) for side in ("gold", "gate"))
    sides = [ASSIGNED_SIDE.format(read=read, checks=checks, signals=selection, top=top, name=name)
             for read, name in ((gold, "gold"), (gate, "gate"))]
    code, text = yosys_script(folder, "assigned", ASSIGNED.format(gold=sides[0], gate=sides[1], outputs=outputs),
                              ASSIGNED_TIMEOUT)
    names = " ".join(sorted(wanted))
    if code == 0 and "SAT proof finished - no model found: SUCCESS!" in text:
        return f"proved, assigned signals equal ({names})"
    if "model found: FAIL!" in text:
        return f"not proved, assigned signals differ ({names})"
    if "ERROR: Assertion failed: selection" in text:
        return f"not proved, assigned signals not found as expected ({names})"
    return None


def prove(row, folder, sources, rtl, methods=METHODS, gated=()):
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.readlines()
    index = locate(lines, row)
    original_lines = list(lines)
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
    verdict = "not proved, no method applies"

    # ASSIGNED SIGNALS
    # Only the mutated line differs, so the parse of both files must agree before the method is
    # used. A difference here is no counterexample for the module, so the other methods follow.
    if "assigned" in methods:
        signals = assigned_signals(original_lines, index)
        if signals is None or signals != assigned_signals(lines, index):
            verdict = "not proved, line is not a combinational assignment"
        else:
            verdict = prove_assigned(signals, folder, gold, gate, top) or \
                "not proved, assigned signals undecided"
            if verdict.startswith("proved"):
                return verdict

    # WHOLE MODULE
    decided = False
    if "combinational" in methods:
        code, text = yosys_script(folder, "combinational", COMBINATIONAL.format(gold=gold, gate=gate, top=top),
                                  COMBINATIONAL_TIMEOUT)
        if code == 0 and "SAT proof finished - no model found: SUCCESS!" in text:
            return "proved, next-state functions equal"
        decided = "model found: FAIL!" in text
        verdict = "not proved, next-state functions differ" if decided else \
            "not proved, next-state functions undecided"

    # A large module can exceed the time limit as one SAT problem, so every signal of the same
    # name in both modules is then proved equal on its own cone, with registers matched by name.
    # These proofs are small but many, so they get a longer limit. A counterexample above
    # already refutes the same claim.
    if not decided and "structural" in methods:
        code, text = yosys_script(folder, "structural", STRUCTURAL.format(gold=gold, gate=gate, top=top),
                                  STRUCTURAL_TIMEOUT)
        if code == 0 and "Equivalence successfully proven!" in text:
            return "proved, every matched signal equal"
        verdict = "not proved, matched signals not all equal"

    # REGISTER CORRESPONDENCE
    # A reset-value mutant of a flag that only matters under a valid bit fails the methods above
    # and can exceed the time limit of the one below. The claim that every register is equal in
    # both copies, the named flags only where their valid bits are set, and every output too, is
    # proved by induction over two steps instead.
    if "correspondence" in methods:
        verdict = prove_correspondence(folder, gold, gate, top, gated)
        if verdict.startswith("proved"):
            return verdict

    # SEQUENTIAL MITER
    if "sequential" not in methods:
        return verdict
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


def settle(mutant, row, build, sources, rtl, methods, gated):
    folder = os.path.join(build, f"mutant_{mutant}")
    os.makedirs(folder, exist_ok=True)
    # The sequential proof refuses to start over a previous run's folder
    shutil.rmtree(os.path.join(folder, "sequential"), ignore_errors=True)
    return prove(row, folder, sources, rtl, methods, gated)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.csv"))
    parser.add_argument("--methods", default=",".join(METHODS))
    parser.add_argument("--equivalent", default=EQUIVALENT)
    args = parser.parse_intermixed_args()
    build, ids = os.path.abspath(args.build), args.ids
    methods = args.methods.split(",")
    if not methods or set(methods) - set(METHODS):
        parser.error(f"--methods takes a list of {', '.join(METHODS)}")
    with open(args.table) as handle:
        rows = {r["id"]: r for r in csv.DictReader(handle)}
    gated = read_gated(args.equivalent)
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
            futures[pool.submit(slots.run, 1, settle, mutant, row, build, sources, rtl,
                                 methods, gated.get(mutant, []))] = row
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
