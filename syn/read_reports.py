"""Summarize the synthesis reports per unit, or the layout reports after route, and judge them.

Synthesis fails on any endpoint under the slack margin, by ideal clocks or by the layout estimate.
Layout fails on negative setup or hold slack, worst or total, at either corner, on any router DRC
fault, on open wiring and on a port or endpoint without a delay. A missing report, a missing
section or a line that does not parse fails as well.
"""

import json
import math
import re
import sys
from pathlib import Path

UNITS = ["lrp_regs", "lrp_shot", "lrp_ingress", "lrp_hist", "lrp_bgest", "lrp_spatial", "lrp_mf",
         "lrp_peak", "lrp_range", "lrp_zoom", "lrp_adapt", "lrp_out"]
MACRO_PREFIX = "fakeregfile"
REGISTER_CELL = re.compile(r"^(DFF|SDF|DHL|DLL)")
SLACK_TARGET = 150.0
MEMORY_LIMIT = 4096
# Timers give a slack of about 1e30 where no path is timed.
NO_PATH_SLACK = 1e29


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def unit_of(name):
    head = re.split(r"[./]", name, maxsplit=1)[0]
    return "lrp_" + head[2:] if head.startswith("u_") else "lrp_top"


# SYNTHESIS
def parse_cells(text):
    modules = {}
    module = None
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("Chip area") or line.startswith("of which"):
            continue
        header = re.fullmatch(r"=== (.+) ===", line)
        if header:
            module = header.group(1)
            modules[module] = {"cells": None, "area": None, "registers": 0, "macros": 0}
            continue
        if module is None:
            raise ReportError(f"cell report line outside a module: {line}")
        entry = modules[module]
        fields = line.split()
        if re.fullmatch(r"\d+ +- +(ports|port bits|submodules)", line):
            continue
        if len(fields) == 3 and fields[1] == "-":
            continue
        if len(fields) != 3 or not fields[0].isdigit():
            raise ReportError(f"cell report line not understood: {line}")
        count, area, name = int(fields[0]), float(fields[1]), fields[2]
        if name == "cells":
            entry["cells"], entry["area"] = count, area
        elif name.startswith(MACRO_PREFIX):
            entry["macros"] += count
        elif REGISTER_CELL.match(name):
            entry["registers"] += count
    for name, entry in modules.items():
        if entry["cells"] is None:
            raise ReportError(f"no cell total for module {name}")
    return modules


def parse_endpoints(text, top):
    worst = {}
    for line in text.splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"Endpoint (\S+), slack (\S+), from (\S+)", line.strip())
        if not match:
            raise ReportError(f"endpoint line not understood: {line}")
        end, slack, start = match.group(1), float(match.group(2)), match.group(3)
        unit = unit_of(end) if top == "lrp_top" else top
        record = worst.setdefault(unit, {"slack": slack, "end": end, "start": start, "under": 0})
        if slack < record["slack"]:
            record.update(slack=slack, end=end, start=start)
        if slack < SLACK_TARGET:
            record["under"] += 1
    if not worst:
        raise ReportError("the endpoint report lists no endpoint")
    return worst


def parse_estimate(text):
    if not re.search(r"^Module \S+: period ", text, re.M):
        raise ReportError("the estimate has no module header")
    paths = []
    for line in text.splitlines():
        if not line.startswith("Path from "):
            continue
        match = re.fullmatch(r"Path from (\S+) to (\S+): .*, slack (-?[\d.]+)", line)
        if not match:
            raise ReportError(f"estimate path line not understood: {line[:160]}")
        paths.append((float(match.group(3)), match.group(1), match.group(2)))
    if not paths:
        raise ReportError("the estimate lists no path")
    return min(paths)


def parse_arrays(text):
    bits = {}
    for line in text.splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != 6:
            raise ReportError(f"register record line not understood: {line}")
        if fields[1] not in ("kept", "copied", "merged"):
            continue
        variable = re.sub(r"(\[[^\]]*\])+$", "", fields[0])
        bits[variable] = bits.get(variable, 0) + 1
    return {name: count for name, count in bits.items() if count > MEMORY_LIMIT}


def parse_output_ports(netlist, top):
    ports = []
    inside = False
    for line in netlist.splitlines():
        if line.startswith(f"module {top}("):
            inside = True
        elif inside and line.startswith("endmodule"):
            break
        elif inside:
            match = re.fullmatch(r"\s*output (?:\[(\d+):(\d+)\] )?(\w+);", line)
            if match and match.group(1):
                high, low = int(match.group(1)), int(match.group(2))
                ports += [f"{match.group(3)}[{bit}]" for bit in range(low, high + 1)]
            elif match:
                ports.append(match.group(3))
    if not ports:
        raise ReportError(f"no output port of {top} found in the netlist")
    return ports


def parse_output_paths(text):
    paths = {}
    for block in re.split(r"\n(?=Endpoint )", text.strip()):
        if not block.strip():
            continue
        lines = block.splitlines()
        head = re.fullmatch(r"Endpoint (\S+), slack (\S+)", lines[0].strip())
        start = re.fullmatch(r"Startpoint (\S+), .*", lines[1].strip()) if len(lines) > 1 else None
        if not head or not start:
            raise ReportError(f"output path not understood: {lines[0]}")
        cells = re.findall(r"-> \S+ \((\S+)\)", block)
        from_port = bool(re.search(r"\(port\)", lines[4] if len(lines) > 4 else ""))
        paths[head.group(1)] = {"slack": float(head.group(2)), "start": start.group(1),
                                "cells": cells, "from_port": from_port}
    return paths


def summarize_outputs(ports, paths):
    plain, inverters, exceptions = 0, 0, []
    for port in ports:
        path = paths.get(port)
        if path is None:
            exceptions.append(f"{port}: no timed path (driven by a constant)")
            continue
        cells = path["cells"]
        starts_at_register = bool(cells) and REGISTER_CELL.match(cells[0]) and not path["from_port"]
        between = cells[1:] if starts_at_register else cells
        others = [cell for cell in between if not re.match(r"^(BUF|INV)", cell)]
        if starts_at_register and not others:
            plain += 1
            inverters += any(cell.startswith("INV") for cell in between)
        else:
            exceptions.append(f"{port}: from {path['start']} through {' '.join(between) or 'nothing'}")
    worst = min(path["slack"] for path in paths.values())
    print(f"output bits: {len(ports)}, from a register through buffers and inverters only: {plain} "
          f"({inverters} with an inverter behind the inverted register output), worst slack "
          f"{worst:.0f} ps")
    for line in exceptions:
        print(f"  exception {line}")


def synth(folder, top):
    modules = parse_cells(read(folder / f"{top}.cells.rpt"))
    worst = parse_endpoints(read(folder / f"{top}.endpoints.rpt"), top)
    estimate, estimate_start, estimate_end = parse_estimate(read(folder / f"{top}.estimate.rpt"))
    arrays = parse_arrays(read(folder / f"{top}.registers.tsv"))
    if "design hierarchy" in modules:
        total = modules["design hierarchy"]
        total["registers"] = sum(m["registers"] for n, m in modules.items() if n != "design hierarchy")
        total["macros"] = sum(m["macros"] for n, m in modules.items() if n != "design hierarchy")
    else:
        total = modules[top]
    rows = [unit for unit in UNITS if unit in modules and unit != top] or [top]

    print("| unit | cells | area (um2) | registers | macros | worst slack (ps) | ends under 150 ps |")
    print("|---|---|---|---|---|---|---|")
    for unit in rows:
        entry = modules[unit]
        record = worst.get(unit)
        slack = f"{record['slack']:.0f}" if record else "no timed end"
        under = record["under"] if record else 0
        print(f"| {unit} | {entry['cells']:,} | {entry['area']:,.0f} | {entry['registers']:,} | "
              f"{entry['macros']} | {slack} | {under} |")
    all_under = sum(record["under"] for record in worst.values())
    block_worst = min(record["slack"] for record in worst.values())
    if rows != [top]:
        print(f"| {top} (whole) | {total['cells']:,} | {total['area']:,.0f} | "
              f"{total['registers']:,} | {total['macros']} | {block_worst:.0f} | {all_under} |")
    print()
    print(f"worst slack by the layout estimate: {estimate:.0f} ps, from {estimate_start} to "
          f"{estimate_end}")
    print(f"worst slack by ideal clocks and fan-out wires: {block_worst:.0f} ps")
    print()
    print("worst path per unit (ideal clocks):")
    for unit in sorted(worst, key=lambda name: worst[name]["slack"]):
        record = worst[unit]
        print(f"  {unit}: {record['slack']:.0f} ps from {record['start']} to {record['end']}")
    print()
    ports = parse_output_ports(read(folder / f"{top}.v"), top)
    summarize_outputs(ports, parse_output_paths(read(folder / f"{top}.outputs.rpt")))
    print()
    if arrays:
        print(f"register arrays over {MEMORY_LIMIT} bits outside the RAM wrapper:")
        for name, count in sorted(arrays.items()):
            print(f"  {name}: {count} bits")
    else:
        print(f"no register array over {MEMORY_LIMIT} bits outside the RAM wrapper")

    failures = []
    if all_under:
        failures.append(f"endpoints under the {SLACK_TARGET:.0f} ps margin by ideal clocks: "
                        f"{all_under}, the worst at {block_worst:.0f} ps")
    if estimate < SLACK_TARGET:
        failures.append(f"the layout estimate leaves {estimate:.0f} ps, under the "
                        f"{SLACK_TARGET:.0f} ps margin, from {estimate_start} to {estimate_end}")
    return failures


# LAYOUT
def metric(metrics, key):
    if key not in metrics:
        raise ReportError(f"missing metric {key}")
    value = metrics[key]
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise ReportError(f"metric {key} is not a number: {value}")
    return value


def number(text, line):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"not a number in the line: {line}")


def parse_corners(text):
    figures = {}
    reset_pins = []
    for line in text.splitlines():
        if not line.strip():
            continue
        reset_match = re.fullmatch(r"recovery and removal checks (\d)", line.strip())
        if reset_match:
            reset_pins.append(reset_match.group(1))
            continue
        match = re.fullmatch(r"(setup|hold) (worst slack|total negative slack) (WC|BC) (-?[\d.e+-]+)",
                             line.strip())
        if not match:
            raise ReportError(f"corner report line not understood: {line}")
        key = match.group(1, 2, 3)
        if key in figures:
            raise ReportError(f"corner report gives {' '.join(key)} twice")
        figures[key] = number(match.group(4), line)
    for check in ("setup", "hold"):
        for kind in ("worst slack", "total negative slack"):
            for corner in ("WC", "BC"):
                if (check, kind, corner) not in figures:
                    raise ReportError(f"the corner report lacks {check} {kind} at {corner}")
    if reset_pins != ["1"]:
        raise ReportError("the corner report does not say once that recovery and removal were timed")
    return figures


def parse_checks(text):
    counts = {}
    for line in text.splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"(wiring faults|timing setup faults) (\d+)", line.strip())
        if not match or match.group(1) in counts:
            raise ReportError(f"check report line not understood: {line}")
        counts[match.group(1)] = int(match.group(2))
    for name in ("wiring faults", "timing setup faults"):
        if name not in counts:
            raise ReportError(f"the check report lacks {name}")
    return counts


def corner_figure(figures, check, kind, corner):
    key = (check, kind, corner)
    if key not in figures:
        raise ReportError(f"the corner report lacks {check} {kind} at {corner}")
    return figures[key]


def parse_drc(text):
    faults = []
    for block in re.split(r"^(?=violation type:)", text, flags=re.M):
        if not block.strip():
            continue
        kind = re.match(r"violation type: (.+)", block)
        sources = re.search(r"^\s*srcs: (.*)$", block, re.M)
        box = re.search(r"bbox = \(([-\d.]+), ([-\d.]+)\) - \(([-\d.]+), ([-\d.]+)\) on Layer (\S+)",
                        block)
        if not kind or not sources or not box:
            raise ReportError(f"DRC report entry not understood: {block.strip()[:120]}")
        faults.append({"kind": kind.group(1).strip(), "sources": sources.group(1).split(),
                       "box": tuple(float(box.group(index)) for index in range(1, 5)),
                       "layer": box.group(5)})
    return faults


def summarize_drc(faults, shown=8):
    counts = {}
    for fault in faults:
        key = (fault["kind"], fault["layer"])
        counts[key] = counts.get(key, 0) + 1
    print()
    print("| DRC fault | layer | count |")
    print("|---|---|---|")
    for (kind, layer), count in sorted(counts.items(), key=lambda item: -item[1]):
        print(f"| {kind} | {layer} | {count} |")
    print()
    print(f"first {min(shown, len(faults))} faults:")
    for fault in faults[:shown]:
        x1, y1, x2, y2 = fault["box"]
        print(f"  {fault['kind']} on {fault['layer']} at ({x1:.3f}, {y1:.3f}) - ({x2:.3f}, {y2:.3f}) "
              f"between {' and '.join(fault['sources'])}")


def pnr(folder, top):
    logs = folder / "logs" / "asap7" / top / "base"
    reports = folder / "reports" / "asap7" / top / "base"
    try:
        final = json.loads(read(logs / "6_report.json"))
        route = json.loads(read(logs / "5_2_route.json"))
    except json.JSONDecodeError as error:
        raise ReportError(f"a metrics file does not parse: {error}")
    corners = parse_corners(read(reports / "6_corners.rpt"))
    checks = parse_checks(read(reports / "6_checks.rpt"))
    drc_text = read(reports / "5_route_drc.rpt")
    faults = parse_drc(drc_text)
    drc_count = len(faults)

    figures = [
        ("setup WNS at WC (ps)", corner_figure(corners, "setup", "worst slack", "WC")),
        ("setup TNS at WC (ps)", corner_figure(corners, "setup", "total negative slack", "WC")),
        ("setup WNS at BC (ps)", corner_figure(corners, "setup", "worst slack", "BC")),
        ("hold WNS at BC (ps)", corner_figure(corners, "hold", "worst slack", "BC")),
        ("hold TNS at BC (ps)", corner_figure(corners, "hold", "total negative slack", "BC")),
        ("hold WNS at WC (ps)", corner_figure(corners, "hold", "worst slack", "WC")),
        ("core area (um2)", metric(final, "finish__design__core__area")),
        ("utilization", metric(final, "finish__design__instance__utilization")),
        ("cells", metric(final, "finish__design__instance__count__stdcell")),
        ("macros", metric(final, "finish__design__instance__count__macros")),
        ("clock skew, setup (ps)", metric(final, "finish__clock__skew__setup")),
        ("wiring faults", checks["wiring faults"]),
        ("ports or endpoints without a delay", checks["timing setup faults"]),
        ("DRC after route", metric(route, "detailedroute__route__drc_errors")),
    ]
    if drc_count != figures[-1][1]:
        raise ReportError(f"the DRC report lists {drc_count} faults, the metrics "
                          f"{figures[-1][1]}")
    print(f"| {top} | value |")
    print("|---|---|")
    for name, value in figures:
        text = f"{value:,.3f}" if isinstance(value, float) else f"{value:,}"
        print(f"| {name} | {text} |")
    if faults:
        summarize_drc(faults)

    failures = []
    for check in ("setup", "hold"):
        for corner in ("WC", "BC"):
            # The sign decides, so that a slack written as -0.0 fails too
            slack = corner_figure(corners, check, "worst slack", corner)
            total = corner_figure(corners, check, "total negative slack", corner)
            if math.copysign(1.0, slack) < 0:
                failures.append(f"negative {check} slack at {corner}: {slack:.1f} ps")
            elif slack >= NO_PATH_SLACK:
                failures.append(f"no {check} path timed at {corner}")
            if math.copysign(1.0, total) < 0:
                failures.append(f"negative total {check} slack at {corner}: {total:.1f} ps")
    if drc_count:
        failures.append(f"{drc_count} router DRC faults left after route")
    if checks["wiring faults"]:
        failures.append(f"{checks['wiring faults']} wiring faults (opens, dead ends, rings or joints)")
    if checks["timing setup faults"]:
        failures.append(f"{checks['timing setup faults']} kinds of port or endpoint without a delay "
                        "(6_check_setup.rpt)")
    return failures


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in ("synth", "pnr"):
        sys.exit("usage: read_reports.py synth|pnr FOLDER TOP")
    kind, folder, top = sys.argv[1], Path(sys.argv[2]), sys.argv[3]
    try:
        failures = (synth if kind == "synth" else pnr)(folder, top)
    except ReportError as error:
        sys.exit(f"FAIL read_reports.py: {error}")
    print()
    for failure in failures:
        print(f"FAIL {top}: {failure}")
    if failures:
        sys.exit(1)
    print(f"PASS {top}: every {kind} gate is met")


if __name__ == "__main__":
    main()
