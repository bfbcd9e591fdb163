#!/usr/bin/env python3
"""Draw the one-line RTL faults once and append them to the mutant table.

Usage: draw_mutants.py [--kind CLASS] [UNIT ..]; with units named, only those units are drawn,
       and with --kind a unit short of rows is refilled with rows of that class.
       draw_mutants.py --since REV --tag NAME --count N [--kind CLASS] UNIT ..; a later draw
       over the lines that the commits since REV added to the named units, N rows a unit, tagged
       NAME, and with --kind only of that class, as for the replacement of a removed row.

Lines are drawn with shuf from a fixed random source, half from control logic, and each
line's fault is the first operator of a fixed list that applies to it, taken from a
position also drawn with shuf. Rows already in the table are kept; a later draw only adds.
"""
import argparse
import csv
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
REMOVED = os.path.join(ROOT, "dv", "mutants", "removed.csv")
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
PER_UNIT = 3

# Unit, the files its lines come from, and the test that must catch its faults
UNITS = [
    ("regs", ["lrp_regs"], "regs"),
    ("shot", ["lrp_shot", "lrp_safety"], "shot"),
    ("ingress", ["lrp_ingress"], "ingress"),
    ("hist", ["lrp_hist", "lrp_ecc"], "hist"),
    ("bgest", ["lrp_bgest", "lrp_log2", "lrp_divider"], "bgest"),
    ("spatial", ["lrp_spatial"], "spatial"),
    ("mf", ["lrp_mf"], "mf"),
    ("peak", ["lrp_peak", "lrp_isqrt"], "peak"),
    ("range", ["lrp_range"], "range"),
    ("zoom", ["lrp_zoom"], "zoom"),
    ("out", ["lrp_out"], "out"),
    ("adapt", ["lrp_adapt"], "adapt"),
    ("compress", ["lrp_out_compress"], "compress"),
]

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![-+=<>])>(?![>=])", ">="),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\^", "&"),
]

CONTROL_WORDS = ("if (", "valid", "ready", "state", "enable", "done", "full", "empty",
                 "last", "start", "busy", "hold", "pending", "grant", "case (")


IDENTIFIER = re.compile(r"(?<![\w'.$`])[A-Za-z_]\w*")
TARGET = re.compile(r"^(?:assign\s+)?([A-Za-z_]\w*)((?:\s*\[[^\]]*\]|\.\w+)*)\s*(?:<=|=)(?!=)")
DECLARATION = re.compile(r"^(input|output|inout|logic|wire|reg|localparam|parameter|typedef|import|"
                         r"genvar|module|function|\w+_t\b)")


def product_lines(lines):
    """Whether each line belongs to the product: neither in a module's assertion section (from
    its ASSERTIONS comment to endmodule), nor in a simulation-only or formal-only block, nor
    inside a checker macro."""
    product = []
    section = False
    checker = 0  # nesting inside a simulation-only block
    depth = 0  # open parentheses of a checker macro
    for text in lines:
        code = text.split("//", 1)[0].strip()
        if text.strip() == "// ASSERTIONS":
            section = True
        if section:
            section = not code.startswith("endmodule")
            product.append(False)
            continue
        if code.startswith(("`ifndef SYNTHESIS", "`ifdef FORMAL")) or (checker and code.startswith("`if")):
            checker += 1
            product.append(False)
            continue
        if checker:
            if checker == 1 and code.startswith("`else"):
                checker = 0
            else:
                checker -= code.startswith("`endif")
            product.append(False)
            continue
        if depth or code.startswith("`LRP_"):
            depth = max(depth + code.count("(") - code.count(")"), 0)
            product.append(False)
            continue
        product.append(True)
    return product


def checker_only(lines, product):
    """Signals assigned in the product but read only by checkers. A signal is live when an output
    port or a line with no single target (a condition, a case, an instance) reads it, or when a
    line that assigns a live signal reads it."""
    reads = {}
    live = set()
    assigned = set()
    declared = set()
    target = None
    for text, keep in zip(lines, product):
        code = text.split("//", 1)[0].strip()
        if not keep or not code:
            continue
        declaration = DECLARATION.match(code)
        if declaration:
            names = IDENTIFIER.findall(re.sub(r"\[[^\]]*\]", "", code.split("=", 1)[0]))
            if declaration.group(1) in ("output", "inout") and names:
                live.add(names[-1])
            elif declaration.group(1) in ("logic", "wire", "reg") or declaration.group(1).endswith("_t"):
                declared.update(names[1:])
            continue
        match = TARGET.match(code)
        if match and not code.startswith(("if", "else", "for")):
            target = match.group(1)
            assigned.add(target)
            used = IDENTIFIER.findall(match.group(2)) + IDENTIFIER.findall(code[match.end():])
            reads.setdefault(target, set()).update(used)
        elif target:
            reads[target].update(IDENTIFIER.findall(code))
        else:
            live.update(IDENTIFIER.findall(code))
        if code.endswith((";", "begin", "end")):
            target = None
    grown = True
    while grown:
        grown = False
        for name in list(live):
            extra = reads.pop(name, set()) - live
            if extra:
                live |= extra
                grown = True
    return (assigned & declared) - live


def line_target(code):
    match = TARGET.match(code.strip())
    if match and not code.strip().startswith(("if", "else", "for")):
        return match.group(1)
    return None


def candidate_lines(path, revision=None):
    rows = []
    if revision:
        relative = os.path.relpath(path, ROOT)
        source = subprocess.run(["git", "-C", ROOT, "show", f"{revision}:{relative}"],
                                    capture_output=True, text=True, check=True).stdout
    else:
        with open(path) as handle:
            source = handle.read()
    lines = source.splitlines()
    # A fault in a checker tests the checker, not the design, so checkers and the logic that
    # only they read are left out of the draw.
    product = product_lines(lines)
    unread = checker_only(lines, product)
    for number, (text, keep) in enumerate(zip(lines, product), 1):
        if not keep:
            continue
        code = text.split("//", 1)[0].rstrip()
        stripped = code.strip()
        if not stripped or stripped.startswith(("`", "input", "output", "logic", "localparam",
                                                "parameter", "typedef", "import", "module",
                                                "end", "for (", "genvar", ".")):
            continue
        if "property" in stripped or line_target(stripped) in unread:
            continue
        if not ("<=" in stripped or "=" in stripped or stripped.startswith(("if", "else if"))):
            continue
        if not any(re.search(pattern, stripped) for pattern, _ in OPERATORS):
            continue
        kind = "control" if any(w in stripped for w in CONTROL_WORDS) else "data"
        rows.append((number, kind, code))
    return rows


def added_lines(path, since):
    """Line numbers of the committed file that the change since REV added."""
    # Uncommitted edits in the working tree belong to no drawn change, so the diff ends at HEAD
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", since, "HEAD", "--", path],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, length = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + length))
    return numbers


def shuf(items, seed_name, count):
    if not items:
        return []
    source = f"/tmp/lrp_shuf_{seed_name}"
    with open(source, "wb") as handle:
        handle.write((seed_name * 4096).encode()[:65536])
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), "--random-source", source], input=text,
                         capture_output=True, text=True, check=True).stdout.split()
    os.remove(source)
    return [items[int(i)] for i in out]


def mutate(code, seed_name):
    applicable = [(p, r) for p, r in OPERATORS if re.search(p, code.split("<=", 1)[-1])]
    if not applicable:
        return None
    pattern, replacement = shuf(applicable, seed_name, 1)[0]
    head, sep, tail = code.partition("<=") if "<=" in code and not code.strip().startswith("if") else ("", "", code)
    new_tail = re.sub(pattern, replacement, tail, count=1)
    if new_tail == tail:
        return None
    return head + sep + new_tail


def unit_files(prefixes):
    # A file belongs to the unit with the longest prefix that names it, so the packer stays out
    # of the output unit's draws.
    others = [p for _, names, _ in UNITS for p in names if p not in prefixes]

    def names(name, prefix):
        return name == prefix + ".sv" or name.startswith(prefix + "_")

    return sorted(f for f in os.listdir(os.path.join(ROOT, "rtl"))
                  if f.endswith(".sv") and any(
                      names(f, p) and not any(names(f, o) and len(o) > len(p) for o in others)
                      for p in prefixes))


def draw_since(rows, removed, units, since, tag, count, fixed=None):
    """Add COUNT rows a unit from the lines added since SINCE, half control where it can, or
    all of class FIXED when it is given."""
    next_id = max([int(r["id"]) for r in rows + removed], default=0) + 1
    taken = {(r["file"], int(r["line"])) for r in rows + removed}
    for position, (unit, prefixes, test) in enumerate(u for u in UNITS if u[0] in units):
        pool = {"control": [], "data": []}
        for name in unit_files(prefixes):
            fresh = added_lines(f"rtl/{name}", since)
            for number, kind, code in candidate_lines(os.path.join(ROOT, "rtl", name), "HEAD"):
                if number in fresh:
                    pool[kind].append((name, number, code))
        control = (count + 1 - position % 2) // 2
        if fixed:
            control = count if fixed == "control" else 0
        wanted = {"control": min(control, len(pool["control"])),
                  "data": min(count - control, len(pool["data"]))}
        # A class with too few new lines hands its share to the other one, unless the class is
        # fixed.
        spare = 0 if fixed else count - wanted["control"] - wanted["data"]
        for share in ("control", "data"):
            extra = min(spare, len(pool[share]) - wanted[share])
            wanted[share] += extra
            spare -= extra
        for kind in ("control", "data"):
            for name, number, code in shuf(pool[kind], f"lrp-{tag}-{unit}-{kind}", len(pool[kind])):
                if wanted[kind] <= 0:
                    break
                if (f"rtl/{name}", number) in taken:
                    continue
                new = mutate(code, f"lrp-{tag}-{unit}-{name}-{number}")
                if new is None:
                    continue
                rows.append({"id": next_id, "unit": unit, "file": f"rtl/{name}", "line": number,
                             "class": kind, "old": code.strip(), "new": new.strip(), "test": test})
                taken.add((f"rtl/{name}", number))
                next_id += 1
                wanted[kind] -= 1
        print(f"{unit}: {len(pool['control'])} control and {len(pool['data'])} data lines added")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*")
    parser.add_argument("--since")
    parser.add_argument("--tag")
    parser.add_argument("--count", type=int, default=PER_UNIT)
    parser.add_argument("--kind", choices=("control", "data"))
    args = parser.parse_args()
    only = set(args.units)
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle))
    removed = []
    if os.path.exists(REMOVED):
        with open(REMOVED) as handle:
            removed = list(csv.DictReader(handle))
    if args.since:
        if not (args.tag and only):
            parser.error("--since needs --tag and the units to draw")
        draw_since(rows, removed, only, args.since, args.tag, args.count, args.kind)
        write_table(rows)
        return 0
    drawn_units = {row["unit"] for row in rows}
    next_id = max([int(r["id"]) for r in rows + removed], default=0) + 1
    control_first = True
    for unit, prefixes, test in UNITS:
        if only and unit not in only:
            control_first = not control_first
            continue
        kept = [r for r in rows if r["unit"] == unit]
        if unit in drawn_units and len(kept) >= PER_UNIT:
            control_first = not control_first
            continue
        files = unit_files(prefixes)
        if not files:
            print(f"{unit}: no RTL yet, not drawn")
            control_first = not control_first
            continue
        pool = {"control": [], "data": []}
        for name in files:
            for number, kind, code in candidate_lines(os.path.join(ROOT, "rtl", name)):
                pool[kind].append((name, number, code))
        wanted = {"control": 2, "data": 1} if control_first else {"control": 1, "data": 2}
        control_first = not control_first
        # A unit whose row was removed because it did not build gets a new draw of that class.
        refill = "-refill" if kept else ""
        taken = {(r["file"], int(r["line"])) for r in kept + removed}
        for row in kept:
            wanted[row["class"]] -= 1
        # The order of the units decides the shares, so a refill after a unit was added names the
        # class of the row it replaces.
        if args.kind:
            missing = PER_UNIT - len(kept)
            wanted = {"control": 0, "data": 0}
            wanted[args.kind] = missing
        for kind in ("control", "data"):
            for name, number, code in shuf(pool[kind], f"lrp-{unit}-{kind}{refill}", wanted[kind] + 4):
                if (f"rtl/{name}", number) in taken:
                    continue
                if wanted[kind] <= 0:
                    break
                new = mutate(code, f"lrp-{unit}-{name}-{number}")
                if new is None:
                    continue
                rows.append({"id": next_id, "unit": unit, "file": f"rtl/{name}", "line": number,
                             "class": kind, "old": code.strip(), "new": new.strip(), "test": test})
                next_id += 1
                wanted[kind] -= 1
    write_table(rows)
    return 0


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in the table")


if __name__ == "__main__":
    sys.exit(main())
