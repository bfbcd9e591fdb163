import os
from dataclasses import dataclass, field

import numpy as np

from . import ecc
from .casefiles import CaseError

COUNT_MAX = 0xFFFF
UPDATE_SPAN = 32  # an update reads and writes its row within this many cycles of its lane cycle
READOUT_START = 11  # the readout reads nothing before C_f + 11, since PROCESSING is first read at C_f + 12
SWEEP_CYCLES = 1024
ANCHORS = ("sync", "trailer", "release")
KINDS = ("flip", "fault")
ECC_INJECT = 0x310


# FAULT FILES
@dataclass
class Fault:
    epoch: int
    anchor: str
    index: int
    offset: int
    kind: str
    buffer: int
    bank: int
    row: int
    a: int
    b: int
    cycle: int = None  # applied cycle, from obs/faults.txt

    def fields(self):
        return (f"{self.anchor} {self.index} {self.offset} {self.kind} {self.buffer} {self.bank} {self.row} "
                f"{self.a} {self.b}")

    def validate(self, where):
        ok = (self.anchor in ANCHORS and self.kind in KINDS and self.index >= 0 and self.offset >= 0
              and self.buffer in (0, 1) and 0 <= self.bank < ecc.NUM_BANKS and 0 <= self.row < ecc.BANK_ROWS)
        if self.kind == "flip":
            ok = ok and 0 <= self.a < ecc.WORD_BITS and -1 <= self.b < ecc.WORD_BITS
        else:
            ok = ok and self.a in (0, 1) and 0 <= self.b < ecc.BANK_ROWS and (self.a or self.b)
        if not ok:
            raise CaseError(f"{where}: bad fault '{self.fields()}'")


def parse_fault_fields(fields, epoch, where):
    if len(fields) != 9:
        raise CaseError(f"{where}: expected 9 fields, got {len(fields)}")
    try:
        values = [int(v) for v in (fields[1], fields[2], fields[4], fields[5], fields[6], fields[7], fields[8])]
    except ValueError:
        raise CaseError(f"{where}: unparsed fault line '{' '.join(fields)}'") from None
    index, offset, buffer, bank, row, a, b = values
    fault = Fault(epoch, fields[0], index, offset, fields[3], buffer, bank, row, a, b)
    fault.validate(where)
    return fault


def read_faults(path):
    """Faults of a case in file order. An 'E n' line makes the following faults count their anchors
    from the reset that starts epoch n."""
    if not os.path.exists(path):
        return []
    faults = []
    epoch = 0
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "E" and len(fields) == 2:
                epoch = int(fields[1])
                continue
            faults.append(parse_fault_fields(fields, epoch, f"faults.txt line {number}"))
    return faults


def write_faults(path, faults):
    epoch = 0
    with open(path, "w") as handle:
        for fault in faults:
            if fault.epoch != epoch:
                epoch = fault.epoch
                handle.write(f"E {epoch}\n")
            handle.write(fault.fields() + "\n")


def read_applied(path):
    """obs/faults.txt: '<cycle> <fault fields>' for every fault the testbench applied."""
    if not os.path.exists(path):
        return None
    applied = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            where = f"obs/faults.txt line {number}"
            if len(fields) != 10 or not fields[0].isdigit():
                raise CaseError(f"{where}: expected '<cycle> <anchor> <index> <offset> <kind> <buffer> <bank> "
                                f"<row> <a> <b>'")
            applied.append((int(fields[0]), fields[1:]))
    return applied


def anchor_cycle(fault, epoch):
    if fault.anchor == "release":
        return epoch.release
    if fault.anchor == "sync":
        return epoch.syncs[fault.index] if fault.index < len(epoch.syncs) else None
    trailers = [beats[-1][0] for beats in epoch.observed_frames]
    return trailers[fault.index] if fault.index < len(trailers) else None


def match_applied(faults, applied, epochs, log):
    """Applied cycle of each fault, checked against its anchor as the ports show it."""
    if not faults:
        log.expect(not applied, f"obs/faults.txt lists {len(applied or [])} faults, but the case plants none")
        return
    if not log.expect(applied is not None, "the case plants faults, but the testbench wrote no obs/faults.txt"):
        return
    log.expect(len(applied) == len(faults), f"{len(faults)} faults planted, {len(applied)} applied")
    for number, (fault, (cycle, fields)) in enumerate(zip(faults, applied)):
        where = f"fault {number} ({fault.fields()})"
        if not log.expect(fields == fault.fields().split(), f"{where}: obs/faults.txt line {number + 1} is "
                                                            f"'{' '.join(fields)}'"):
            continue
        if fault.epoch >= len(epochs):
            log.fail(f"{where}: epoch {fault.epoch} never started")
            continue
        anchor = anchor_cycle(fault, epochs[fault.epoch])
        if log.expect(anchor is not None, f"{where}: its anchor never came, yet it was applied at {cycle}"):
            log.expect(cycle == anchor + fault.offset, f"{where}: applied at {cycle}, expected "
                                                       f"{anchor + fault.offset}")
            fault.cycle = cycle


# STORE
@dataclass
class Read:
    """A corrected or uncorrectable row read, with the span of its first read."""
    kind: str
    buffer: int
    bank: int
    row: int
    syndrome: int
    channel: int
    detect: tuple  # (earliest, latest) cycle of the read
    frame: int
    first_read: tuple = None  # (earliest, latest) setup cycle of the first register read that sees it


@dataclass
class FrameEcc:
    reads: list = field(default_factory=list)
    delivered: dict = field(default_factory=dict)  # (channel, bin) -> count as the readout gave it
    lost: dict = field(default_factory=dict)  # (channel, bin) -> counts lost to saturation
    saturation_cycles: dict = field(default_factory=dict)  # (channel, bin) -> lane cycle of the first loss
    fires: list = field(default_factory=list)  # (earliest, latest) of injections fired on this frame's buffer

    @property
    def ce(self):
        return sum(1 for r in self.reads if r.kind == ecc.CORRECTED)

    @property
    def ue(self):
        return sum(1 for r in self.reads if r.kind == ecc.UNCORRECTABLE)

    @property
    def mask(self):
        bits = 0
        for r in self.reads:
            if r.kind == ecc.UNCORRECTABLE:
                bits |= 1 << r.channel
        return bits


@dataclass
class Disturbance:
    cycle: int
    kind: str  # flip or fault
    mask: int = 0
    buffer_xor: int = 0
    row_xor: int = 0
    source: str = ""


@dataclass
class Injection:
    armed: int  # completion cycle of the arming write
    replaced: float  # completion cycle of the next ECC_INJECT write
    word: int
    fire: tuple = None  # (earliest, latest, frame number) once decided
    decided: bool = False
    never: bool = False
    ambiguous: bool = False


class Ambiguous(Exception):
    pass


class EccStore:
    """The 72-bit rows of the two buffers, walked only where a fault or an injection touches them.
    Every other row holds the fault-free counts of the frames."""

    def __init__(self, epoch, faults, log):
        self.epoch = epoch
        self.log = log
        self.release = epoch.release
        self.rows = {}
        for fault in faults:
            if fault.cycle is None or not epoch.high <= fault.cycle < epoch.end:
                continue
            key = (fault.buffer, fault.bank, fault.row)
            if fault.kind == "flip":
                item = Disturbance(fault.cycle, "flip", mask=ecc.flip_mask(fault.a, fault.b),
                                   source=f"flip {fault.fields()}")
            else:
                item = Disturbance(fault.cycle, "fault", buffer_xor=fault.a, row_xor=fault.b,
                                   source=f"fault {fault.fields()}")
                self.rows.setdefault(((fault.buffer ^ fault.a), fault.bank, fault.row ^ fault.b), [])
            self.rows.setdefault(key, []).append(item)
        self.injections = self.read_injections()
        self.events = {}
        self.problems = []

    def read_injections(self):
        writes = [(c, d) for c, a, d, err in self.epoch.writes if a == ECC_INJECT and not err]
        injections = []
        for index, (cycle, data) in enumerate(writes):
            replaced = writes[index + 1][0] if index + 1 < len(writes) else self.epoch.end
            if data >> 31 & 1:
                injection = Injection(cycle, replaced, data)
                if cycle < self.release + SWEEP_CYCLES:
                    self.problem(f"ECC_INJECT armed at {cycle}, inside the init sweep, which the model does not "
                                 f"place cycle by cycle")
                    injection.decided = injection.never = injection.ambiguous = True
                injections.append(injection)
        return injections

    def needs_events(self):
        return bool(self.rows or self.injections)

    def problem(self, message):
        self.problems.append(message)
        self.log.fail(f"epoch {self.epoch.index}: the outcome of a planted fault depends on timing that the "
                      f"ports do not show: {message}")

    # EVENTS
    def frame_events(self, frame):
        """(cycle, bank, row, lane, channel, bin) arrays of a frame's binned events, in lane order."""
        if frame.number not in self.events:
            binned = frame.counts.binned if frame.counts is not None else None
            if binned is None:
                empty = np.zeros(0, dtype=np.int64)
                self.events[frame.number] = (empty,) * 6
            else:
                cycle, channel, bins = binned
                high = (bins & 3) ^ (channel & 3)
                low = (bins >> 2 & 3) ^ (channel >> 2 & 3)
                bank = high << 2 | low
                row = channel << 4 | bins >> 6
                lane = bins >> 4 & 3
                order = np.argsort(cycle, kind="stable")
                self.events[frame.number] = tuple(a[order] for a in (cycle, bank, row, lane, channel, bins))
        return self.events[frame.number]

    def row_events(self, frame, bank, row):
        """Lane cycles and lanes of a frame's events on one row, grouped once per frame."""
        key = ("rows", frame.number)
        if key not in self.events:
            cycle, banks, rows, lane, _, _ = self.frame_events(frame)
            ids = banks * ecc.BANK_ROWS + rows
            order = np.argsort(ids, kind="stable")
            ids, cycle, lane = ids[order], cycle[order].tolist(), lane[order].tolist()
            starts = np.flatnonzero(np.r_[True, ids[1:] != ids[:-1]]) if len(ids) else np.zeros(0, dtype=np.int64)
            ends = np.r_[starts[1:], len(ids)]
            self.events[key] = {int(ids[a]): (cycle[a:b], lane[a:b]) for a, b in zip(starts, ends)}
        return self.events[key].get(bank * ecc.BANK_ROWS + row, ([], []))

    def buffer_frames(self, buffer, last):
        return [f for f in self.epoch.frames[:last + 1] if f.buffer == buffer]

    # ROW WALK
    def walk(self, key, last, stop=None, depth=0):
        """Walks one row through the frames of its buffer up to frame `last`. Returns the per-frame
        outcomes, the stored word before cycle `stop` and the spans in which the word may change."""
        buffer, bank, row = key
        address = ecc.ecc_address(buffer, row)
        channel, bins = ecc.row_bins(bank, row)
        disturbances = sorted(self.rows.get(key, []), key=lambda d: d.cycle)
        state = {"values": [0] * ecc.LANES, "mask": 0, "fault": None, "next": 0, "word": None}
        outcomes = {}
        changes = []

        def stored():
            return ecc.encode(ecc.pack_lanes(state["values"]), address) ^ state["mask"]

        def reach(cycle):
            if stop is not None and state["word"] is None and stop <= cycle:
                state["word"] = stored()

        def take(before, frame_events):
            while state["next"] < len(disturbances) and disturbances[state["next"]].cycle < before:
                item = disturbances[state["next"]]
                state["next"] += 1
                reach(item.cycle)
                changes.append((item.cycle, item.cycle))
                if item.cycle <= self.release:
                    continue
                if item.cycle < self.release + SWEEP_CYCLES:
                    raise Ambiguous(f"{item.source} at {item.cycle} lands inside the init sweep")
                busy = [t for t in frame_events if item.cycle - UPDATE_SPAN <= t <= item.cycle]
                if busy and item.kind == "flip" and overwritten(item.cycle, frame_events):
                    continue
                if busy:
                    raise Ambiguous(f"{item.source} at {item.cycle} meets the update of lane cycle {busy[0]} in "
                                    f"flight")
                if item.kind == "flip":
                    state["mask"] ^= item.mask
                else:
                    state["fault"] = item

        def used_read(frame, outcome, span):
            fault = state["fault"]
            if fault is None and not state["mask"]:
                return
            word = stored()
            if fault is not None:
                other = (buffer ^ fault.buffer_xor, bank, row ^ fault.row_xor)
                if depth:
                    raise Ambiguous(f"{fault.source}: the row it reads has an address fault of its own")
                word = self.content(other, span, frame.number + 1, depth + 1)
            kind, syndrome, data = ecc.decode(word, address)
            if kind != ecc.CLEAN:
                outcome.reads.append(Read(kind, buffer, bank, row, syndrome, channel, span, frame.number))
            state["values"] = ecc.unpack_lanes(data)
            state["mask"] = 0
            state["fault"] = None

        for frame in self.buffer_frames(buffer, last):
            outcome = outcomes.setdefault(frame.number, FrameEcc())
            cycles, lanes = self.row_events(frame, bank, row)
            for t, lane in zip(cycles, lanes):
                take(t, cycles)
                reach(t)
                used_read(frame, outcome, (t, t + UPDATE_SPAN))
                changes.append((t, t + UPDATE_SPAN))
                value = state["values"][lane]
                if value == COUNT_MAX:
                    where = (channel, bins[lane])
                    outcome.lost[where] = outcome.lost.get(where, 0) + 1
                    outcome.saturation_cycles.setdefault(where, t)
                else:
                    state["values"][lane] = value + 1
            if frame.done is None:
                break
            start = frame.close + READOUT_START
            take(start, cycles)
            late = [d for d in disturbances[state["next"]:] if d.cycle <= frame.done]
            if late:
                raise Ambiguous(f"{late[0].source} at {late[0].cycle} lands in the readout of frame "
                                f"{frame.number} ({start} to {frame.done})")
            reach(start)
            used_read(frame, outcome, (start, frame.done))
            if any(state["values"]):
                changes.append((start, frame.done))
            for lane in range(ecc.LANES):
                outcome.delivered[(channel, bins[lane])] = state["values"][lane]
            state["values"] = [0] * ecc.LANES
        if stop is not None and state["word"] is None:
            take(stop, [])
            reach(stop)
            if state["word"] is None:
                state["word"] = stored()
        return outcomes, state["word"], changes

    def content(self, key, span, last, depth):
        """Stored word of another row over a read's span, which must not change inside it."""
        low, high = span
        _, word, changes = self.walk(key, min(last, len(self.epoch.frames) - 1), stop=low, depth=depth)
        moving = [c for c in changes if c[0] <= high and c[1] >= low - UPDATE_SPAN]
        if moving:
            raise Ambiguous(f"row {key} that an address fault reads may change between {low} and {high}")
        return word

    # INJECTION
    def candidates(self, injection, limit):
        """(earliest, latest, sure, row key, frame, flip cycle) of the matching writes after the arming
        write, from the frames whose writes can come before `limit`."""
        fields = ecc.inject_fields(injection.word)
        found = []
        for frame in self.epoch.frames:
            if frame.boundary >= limit:
                break
            cycle, bank, row, _, _, _ = self.frame_events(frame)
            take = bank == fields["bank"]
            if not fields["any_row"]:
                take &= row == fields["row"]
            by_row = {}
            for t, r in zip(cycle[take].tolist(), row[take].tolist()):
                by_row.setdefault(r, []).append(t)
            for r, times in by_row.items():
                times = sorted(set(times))
                for index, t in enumerate(times):
                    if t + UPDATE_SPAN <= injection.armed:
                        continue
                    following = times[index + 1] if index + 1 < len(times) else None
                    gap = following - t if following is not None else None
                    if gap is not None and gap <= 1:
                        continue  # a younger update of the row is in flight at this write
                    sure = gap is None or gap > UPDATE_SPAN + 1
                    found.append((t + 1, t + UPDATE_SPAN, sure, (frame.buffer, fields["bank"], r), frame,
                                  t + UPDATE_SPAN + 1))
            if frame.done is not None:
                start = frame.close + READOUT_START
                rows = range(ecc.BANK_ROWS) if fields["any_row"] else [fields["row"]]
                if frame.done > injection.armed:
                    for r in rows:
                        found.append((max(start, injection.armed + 1), frame.done, True,
                                      (frame.buffer, fields["bank"], r), frame, frame.done + 1))
        return sorted(found, key=lambda c: (c[1], c[0]))

    def decide_injections(self, limit):
        for injection in self.injections:
            if injection.decided:
                continue
            found = [c for c in self.candidates(injection, limit) if c[1] > injection.armed]
            sure = [c for c in found if c[2] and c[0] > injection.armed]
            if not sure or sure[0][1] >= limit:
                if injection.replaced < limit and not [c for c in found if c[0] <= injection.replaced]:
                    injection.decided = injection.never = True
                elif limit == float("inf"):
                    injection.decided = injection.never = True
                    if found:
                        injection.ambiguous = True
                        self.problem(f"the ECC_INJECT armed at {injection.armed} may or may not fire on the "
                                     f"write to row {found[0][3]} from {found[0][0]} to {found[0][1]}")
                continue
            first = sure[0]
            injection.decided = True
            rivals = [c for c in found if c is not first and c[0] <= first[1]]
            if rivals or injection.replaced <= first[1]:
                injection.never = injection.ambiguous = True
                self.problem(f"the ECC_INJECT armed at {injection.armed} can fire on more than one write "
                             f"(first sure write to row {first[3]} from {first[0]} to {first[1]})")
                continue
            injection.fire = (first[0], first[1], first[4].number)
            self.rows.setdefault(first[3], []).append(
                Disturbance(first[5], "flip", mask=ecc.inject_mask(injection.word),
                            source=f"injection armed at {injection.armed}"))

    # FRAMES
    def finish(self, frame):
        """ECC outcome of a frame whose own events and those of the next frame are known."""
        limit = frame.done if frame.done is not None else float("inf")
        if frame.number == len(self.epoch.frames) - 1:
            limit = float("inf")
        self.decide_injections(limit)
        result = FrameEcc()
        for injection in self.injections:
            if injection.fire is not None and injection.fire[2] == frame.number:
                result.fires.append(injection.fire[:2])
        for key in sorted(self.rows):
            if key[0] != frame.buffer:
                continue
            try:
                outcomes, _, _ = self.walk(key, frame.number)
            except Ambiguous as error:
                if str(error) not in self.problems:
                    self.problem(str(error))
                continue
            outcome = outcomes.get(frame.number)
            if outcome is None:
                continue
            result.reads += outcome.reads
            result.delivered.update(outcome.delivered)
            result.lost.update(outcome.lost)
            result.saturation_cycles.update(outcome.saturation_cycles)
            for (channel, bin_index) in outcome.delivered:
                result.lost.setdefault((channel, bin_index), 0)
        for read in result.reads:
            read.first_read = (read.detect[0] + 1, frame.done + 2 if frame.done is not None else float("inf"))
        return result


def overwritten(cycle, lane_cycles):
    """A flip lands between the read and the write of an update for certain when the row has an
    update in every lane cycle from UPDATE_SPAN before it to one after it. Every read in that run but
    the first is replaced by the row of the update ahead of it, so the next write overwrites the flip
    before a used read can see it."""
    present = set(lane_cycles)
    return all(t in present for t in range(cycle - UPDATE_SPAN, cycle + 2))


def apply_to_counts(result, hist, raw):
    """The frame's counts with the walked rows as the readout delivered them, and the saturation loss
    and flags that follow from them."""
    hist = np.array(hist, dtype=np.int64)
    lost = np.maximum(np.asarray(raw, dtype=np.int64) - COUNT_MAX, 0)
    for (channel, bin_index), value in result.delivered.items():
        hist[channel, bin_index] = value
    for (channel, bin_index), amount in result.lost.items():
        lost[channel, bin_index] = amount
    return hist, int(lost.sum()), lost.sum(axis=1) > 0


def spread_flags(mask, snapshot, present, weights_of):
    """Flagged channels after the spatial filter: a filtered channel takes the flags of its present
    neighbours of nonzero weight."""
    if not snapshot.profile.spatial:
        return mask
    spread = mask
    for channel in range(64):
        if not present[channel]:
            continue
        _, neighbours = weights_of(snapshot.profile, channel, snapshot.cols, present)
        if any(w and mask >> n & 1 for n, w, _ in neighbours):
            spread |= 1 << channel
    return spread
