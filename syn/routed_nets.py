import re
import sys
from pathlib import Path


def read_nets(text):
    section = re.search(r"^NETS (\d+) ;\n(.*?)^END NETS", text, re.M | re.S)
    if not section:
        sys.exit("routed_nets.py: the DEF has no NETS section")
    declared = int(section.group(1))
    nets = []
    for entry in re.split(r"^\s*- ", section.group(2), flags=re.M)[1:]:
        body = entry.split(";")[0]
        name = body.split()[0]
        head = body.split("+")[0]
        pins = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", head))
        nets.append((name, pins, "ROUTED" in body))
    if len(nets) != declared:
        sys.exit(f"routed_nets.py: NETS declares {declared} nets, {len(nets)} read")
    return nets


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: routed_nets.py 6_final.def")
    nets = read_nets(Path(sys.argv[1]).read_text())
    joined = [net for net in nets if net[1] >= 2]
    open_nets = [net for net in joined if not net[2]]
    print(f"nets {len(nets):,}, with two or more pins {len(joined):,}, without a wire "
          f"{len(open_nets):,}")
    for name, pins, _ in open_nets[:20]:
        print(f"  {name} ({pins} pins)")
    sys.exit(1 if open_nets else 0)


if __name__ == "__main__":
    main()
