import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))
from read_reports import ReportError, parse_drc, read  # noqa: E402

EDGE_WINDOW = 1.0


def read_macros(text):
    macros = []
    for match in re.finditer(r"^macro (\S+) (R0|MY) at ([\d.]+) ([\d.]+)$", text, re.M):
        macros.append({"name": match.group(1).replace("\\", ""), "orient": match.group(2),
                       "x": float(match.group(3)), "y": float(match.group(4))})
    if not macros:
        raise ReportError("the macro placement log places no macro")
    return macros


def read_lef(text):
    size = re.search(r"SIZE ([\d.]+) BY ([\d.]+) ;", text)
    if not size:
        raise ReportError("the macro LEF has no SIZE")
    pins = []
    for match in re.finditer(r"PIN (\S+)\n(.*?)END \1", text, re.S):
        if "USE SIGNAL" not in match.group(2):
            continue
        rect = re.search(r"RECT ([\d.]+) ([\d.]+) ([\d.]+) ([\d.]+) ;", match.group(2))
        if not rect:
            raise ReportError(f"macro pin {match.group(1)} has no shape")
        pins.append((match.group(1), (float(rect.group(2)) + float(rect.group(4))) / 2))
    return float(size.group(1)), float(size.group(2)), pins


def place(fault, macros, width, height, pins):
    x1, y1, x2, y2 = fault["box"]
    centre_x, centre_y = (x1 + x2) / 2, (y1 + y2) / 2
    best = None
    for macro in macros:
        edge = macro["x"] + (width if macro["orient"] == "MY" else 0.0)
        offset = centre_y - macro["y"]
        if not -EDGE_WINDOW <= offset <= height + EDGE_WINDOW:
            continue
        # Distance from the edge, positive outside the macro
        gap = edge - centre_x if macro["orient"] == "R0" else centre_x - edge
        if best is None or abs(gap) < abs(best[1]):
            best = (macro, gap, edge, offset)
    if best is None or abs(best[1]) > EDGE_WINDOW:
        return "away from every pin edge"
    macro, gap, edge, offset = best
    pin = min(pins, key=lambda item: abs(item[1] - offset))
    return (f"{macro['orient']} macro {macro['name']}, pin edge x = {edge:.3f}, "
            f"{gap:+.3f} um off it, {offset:.3f} um above the origin, nearest pin {pin[0]}")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: fault_places.py 2_2_floorplan_macro.log MACRO.lef 5_route_drc.rpt")
    try:
        macros = read_macros(read(Path(sys.argv[1])))
        width, height, pins = read_lef(read(Path(sys.argv[2])))
        faults = parse_drc(read(Path(sys.argv[3])))
    except ReportError as error:
        sys.exit(f"fault_places.py: {error}")
    for fault in faults:
        print(f"{fault['kind']} on {fault['layer']}, {' '.join(fault['sources'])}: "
              f"{place(fault, macros, width, height, pins)}")


if __name__ == "__main__":
    main()
