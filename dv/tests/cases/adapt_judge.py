import json
import os
import sys

from lrp_model import regmap as rm

TABLES = {"A": rm.ADAPT_STATE_A, "B": rm.ADAPT_STATE_B}


def read_tables(case_dir, base):
    """Every complete read of one AUTO state table, eight words in a row, as 64 shifts."""
    tables = []
    words = {}
    with open(os.path.join(case_dir, "obs", "reads.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 4:
                continue
            index = (int(fields[1], 16) - base) // 4
            if int(fields[1], 16) % 4 or not 0 <= index < 8 or int(fields[3]):
                words = {}
                continue
            if index == 0:
                words = {}
            words[index] = int(fields[2], 16)
            if index == 7 and len(words) == 8:
                tables.append([words[c // 8] >> 4 * (c % 8) & 7 for c in range(64)])
                words = {}
    return tables


def reversals(tables, channel):
    """Times the channel's shift turned from rising to falling or back."""
    steps = [b[channel] - a[channel] for a, b in zip(tables, tables[1:]) if b[channel] != a[channel]]
    return sum(1 for a, b in zip(steps, steps[1:]) if (a > 0) != (b > 0))


def main(argv):
    if len(argv) != 2:
        print("usage: adapt_judge.py <case_dir>")
        return 2
    case_dir = argv[1]
    with open(os.path.join(case_dir, "case.json")) as handle:
        name = json.load(handle)["name"]
    failures = []
    reads = 0
    for which, base in TABLES.items():
        tables = read_tables(case_dir, base)
        reads += len(tables)
        if not tables:
            continue
        turned = [c for c in range(64) if reversals(tables, c)]
        print(f"TARGET adapt_state_{which}_reversing_channels {len(turned)} 0 {'ok' if not turned else 'MISS'}")
        print(f"INFO adapt_state_{which} reads {len(tables)} last {''.join(str(s) for s in tables[-1])}")
        if turned:
            failures.append(f"profile {which}: channels {turned[:16]} rose and fell in turn")
    if not reads:
        failures.append("no complete read of an AUTO state table")
    for failure in failures:
        print(f"FAIL {name}: {failure}")
    if failures:
        return 1
    print(f"PASS {name} judged {reads} table reads")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
