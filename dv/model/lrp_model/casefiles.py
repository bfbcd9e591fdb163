import json
import os
import re

import numpy as np

from .markers import marker_lines, read_marker_line


class CaseError(Exception):
    pass


def read_lines(path, required=True):
    if not os.path.exists(path):
        if required:
            raise CaseError(f"missing file {os.path.basename(path)}")
        return []
    with open(path) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


EVENT_BLOCK = re.compile(r"(?:[0-9]{1,18} [0-9]{1,18}\n)*")  # within int64
BLANK_LINE = re.compile(r"^\s*$", re.MULTILINE)


def event_block(lines, first, count, number):
    """(channel, time) pairs of the `count` event lines from lines[first], the first being line
    `number`."""
    block = lines[first:first + count]
    text = "\n".join(block) + "\n"
    if len(block) == count and EVENT_BLOCK.fullmatch(text):
        values = np.fromstring(text, dtype=np.int64, sep=" ")
        return list(zip(values[0::2].tolist(), values[1::2].tolist()))
    # lines out of the plain form are parsed one by one, to name the bad one
    events = []
    for offset, line in enumerate(block):
        fields = line.split()
        if len(fields) != 2:
            raise CaseError(f"shots.txt line {number + offset}: expected '<channel> <time>'")
        events.append((int(fields[0]), int(fields[1])))
    return events


def parse_shots(path):
    """Returns {epoch: {"shots": {(frame, ordinal): entry}, "global": [(cycle, channel, time)]}}."""
    if not os.path.exists(path):
        raise CaseError(f"missing file {os.path.basename(path)}")
    with open(path) as handle:
        text = handle.read()
    body = text[:-1] if text.endswith("\n") else text
    if body and "#" not in body and not BLANK_LINE.search(body):
        lines = body.split("\n")
    else:
        lines = [line for line in text.split("\n") if line.strip() and not line.startswith("#")]
    epochs = {}
    epoch = 0
    current = None
    index = 0
    while index < len(lines):
        number = index + 1
        fields = lines[index].split()
        index += 1
        book = epochs.setdefault(epoch, {"shots": {}, "global": []})
        tag = fields[0]
        if tag == "E":
            epoch = int(fields[1])
            current = None
        elif tag == "S":
            frame, ordinal, start, count = (int(v) for v in fields[1:5])
            close = int(fields[5]) if len(fields) > 5 else None
            if count < 0 or index + count > len(lines):
                event_block(lines, index, len(lines) - index, number + 1)
                raise CaseError("shots.txt ends inside an S block")
            events = event_block(lines, index, count, number + 1)
            index += count
            current = {"start_time": start, "events": events, "close": close, "raw": []}
            book["shots"][(frame, ordinal)] = current
        elif tag == "X":
            if current is None:
                raise CaseError(f"shots.txt line {number}: X outside an S block")
            current["raw"].append(("E", int(fields[1]), int(fields[2]), int(fields[3])))
        elif tag == "M":
            if current is None:
                raise CaseError(f"shots.txt line {number}: M outside an S block")
            current["raw"].append(("M", int(fields[1]), int(fields[2]), 0))
        elif tag in ("D", "P"):
            if current is None:
                raise CaseError(f"shots.txt line {number}: {tag} outside an S block")
            read_marker_line(fields, current)
        elif tag == "G":
            book["global"].append((int(fields[1]), int(fields[2]), int(fields[3])))
        else:
            raise CaseError(f"shots.txt line {number}: unknown tag {tag}")
    return epochs


def write_shots(path, epochs):
    with open(path, "w") as handle:
        for epoch in sorted(epochs):
            if epoch:
                handle.write(f"E {epoch}\n")
            book = epochs[epoch]
            for (frame, ordinal), entry in sorted(book["shots"].items()):
                close = entry.get("close")
                tail = f" {close}" if close is not None else ""
                handle.write(f"S {frame} {ordinal} {entry['start_time']} {len(entry['events'])}{tail}\n")
                handle.write("".join([f"{channel} {time}\n" for channel, time in entry["events"]]))
                for kind, offset, a, b in entry.get("raw", []):
                    if kind == "E":
                        handle.write(f"X {offset} {a} {b}\n")
                    else:
                        handle.write(f"M {offset} {a}\n")
                for line in marker_lines(entry):
                    handle.write(line + "\n")
            for cycle, channel, time in book.get("global", []):
                handle.write(f"G {cycle} {channel} {time}\n")


def parse_apb_writes(path):
    """W and WE ops of apb.txt per reset epoch, as (addr, data, strobe)."""
    epochs = [[]]
    for fields in read_lines(path):
        if fields[0] in ("W", "WE"):
            strobe = int(fields[3], 16) if len(fields) > 3 else 0xF
            epochs[-1].append((int(fields[1], 16), int(fields[2], 16), strobe))
        elif fields[0] == "RESET":
            epochs.append([])
    return epochs


def parse_apb_preloads(path):
    """PRELOAD ops of apb.txt per reset epoch, as (channel, 1,024 counts) in script order."""
    epochs = [[]]
    for fields in read_lines(path):
        if fields[0] == "PRELOAD":
            digits = fields[2]
            if len(digits) != 4 * 1024:
                raise CaseError(f"apb.txt: PRELOAD of channel {fields[1]} has {len(digits)} hex digits")
            counts = [int(digits[4 * n:4 * n + 4], 16) for n in range(1024)]
            epochs[-1].append((int(fields[1]), counts))
        elif fields[0] == "RESET":
            epochs.append([])
    return epochs


def parse_plusargs(path):
    args = {}
    for fields in read_lines(path, required=False):
        for item in fields:
            if item.startswith("+") and "=" in item:
                name, value = item[1:].split("=", 1)
                args[name] = value
    return args


class Observations:
    def __init__(self, case_dir):
        obs = os.path.join(case_dir, "obs")
        if not os.path.isdir(obs):
            raise CaseError("no obs folder: the testbench did not run")
        self.records = []
        for fields in read_lines(os.path.join(obs, "records.txt")):
            self.records.append((int(fields[0]), int(fields[1], 16), len(fields) > 2 and fields[2] == "L"))
        self.syncs = [int(f[0]) for f in read_lines(os.path.join(obs, "sync.txt"))]
        self.triggers = [int(f[0]) for f in read_lines(os.path.join(obs, "trig.txt"))]
        self.gates = [(int(f[0]), int(f[1], 16)) for f in read_lines(os.path.join(obs, "gate.txt"))]
        self.reads = [(int(f[0]), int(f[1], 16), int(f[2], 16), int(f[3]))
                      for f in read_lines(os.path.join(obs, "reads.txt"))]
        self.writes = [(int(f[0]), int(f[1], 16), int(f[2], 16), int(f[3]))
                       for f in read_lines(os.path.join(obs, "writes.txt"))]
        self.irqs = [(int(f[0]), int(f[1])) for f in read_lines(os.path.join(obs, "irq.txt"), required=False)]
        self.resets = [(int(f[0]), int(f[1])) for f in read_lines(os.path.join(obs, "resets.txt"))]
        self.axi = read_lines(os.path.join(obs, "axi.txt"), required=False)
        self.memory = {int(f[0], 16): int(f[1], 16) for f in read_lines(os.path.join(obs, "mem.txt"),
                                                                             required=False)}
        # S-block events that the TDC model held back while their channel's gate stayed closed
        # channels whose counts the testbench forced into both histogram buffers
        self.preloads = [(int(f[0]), int(f[1])) for f in read_lines(os.path.join(obs, "preload.txt"),
                                                                   required=False)]
        self.withheld = [tuple(int(v) for v in f) for f in read_lines(os.path.join(obs, "tdc_withheld.txt"))]
        if any(len(f) != 5 for f in self.withheld):
            raise CaseError("tdc_withheld.txt: expected '<epoch> <frame> <ordinal> <channel> <time>' lines")
        if not self.resets:
            raise CaseError("resets.txt has no power-on reset line")
        # faults the testbench applied, or None when it wrote no fault log
        from .histstore import read_applied
        self.faults_applied = read_applied(os.path.join(obs, "faults.txt"))


def load_case_json(case_dir):
    path = os.path.join(case_dir, "case.json")
    if not os.path.exists(path):
        raise CaseError("missing case.json")
    with open(path) as handle:
        return json.load(handle)
