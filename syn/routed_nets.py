import re
import sys
from pathlib import Path


def read_nets(text):
    section = re.search(r"^NETS (\d+) ;\n(.*?)^END NETS", text, re.M | re.S)
    if not section:
        sys.exit("FAIL routed_nets.py: the DEF has no NETS section")
    declared = int(section.group(1))
    # A comment line could hold a ROUTED keyword of a wire that is gone
    listed = re.sub(r"^\s*#.*$", "", section.group(2), flags=re.M)
    nets = []
    for entry in re.split(r"^\s*- ", listed, flags=re.M)[1:]:
        body = entry.split(";")[0]
        name = body.split()[0]
        head = body.split("+")[0]
        pins = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", head))
        nets.append((name, pins, re.search(r"\+\s*ROUTED\b", body) is not None))
    if len(nets) != declared:
        sys.exit(f"FAIL routed_nets.py: NETS declares {declared} nets, {len(nets)} read")
    return nets


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: routed_nets.py 6_final.def")
    path = Path(sys.argv[1])
    if not path.is_file():
        sys.exit(f"FAIL routed_nets.py: missing layout {path}")
    nets = read_nets(path.read_text())
    joined = [net for net in nets if net[1] >= 2]
    open_nets = [net for net in joined if not net[2]]
    print(f"nets {len(nets):,}, with two or more pins {len(joined):,}, without a wire "
          f"{len(open_nets):,}")
    for name, pins, _ in open_nets[:20]:
        print(f"  {name} ({pins} pins)")
    if open_nets:
        sys.exit(f"FAIL routed_nets.py: {len(open_nets):,} nets of two or more pins have no wire")
    if not joined:
        sys.exit("FAIL routed_nets.py: no net with two or more pins")


if __name__ == "__main__":
    main()
