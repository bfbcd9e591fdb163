from dataclasses import dataclass, field
from itertools import chain
from operator import itemgetter

import numpy as np

from .adapt import selected
from .process import (NUM_BINS, NUM_CHANNELS, NUM_WINDOWS, SEGMENT_BINS, channel_windows, is_aligned, offset_ticks,
                      pre_window_span)

COUNT_MAX = 0xFFFF

# Out-of-window events stay out of the accepted count, so that accepted equals bins plus
# saturation loss plus drops.
OUT_OF_WINDOW_IN_ACCEPTED = False


@dataclass
class FrameCounts:
    raw: np.ndarray = field(default_factory=lambda: np.zeros((NUM_CHANNELS, NUM_BINS), dtype=np.int64))
    accepted: int = 0
    gated: int = 0
    out_of_window: int = 0
    missed: int = 0
    oow_channel: np.ndarray = field(default_factory=lambda: np.zeros(NUM_CHANNELS, dtype=np.int64))
    pre_window: np.ndarray = field(default_factory=lambda: np.zeros((NUM_CHANNELS, NUM_WINDOWS), dtype=np.int64))
    accepted_cycles: list = field(default_factory=list)
    binned: tuple = None  # lane cycle, channel and bin of every binned event, as arrays

    def histogram(self):
        counts = np.minimum(self.raw, COUNT_MAX)
        lost = self.raw - counts
        return counts, int(lost.sum()), lost.sum(axis=1) > 0


def bin_of(delay, channel, snapshot):
    """Bin of an accepted event, or None when a windowed channel misses both windows."""
    profile = snapshot.profile
    windows = channel_windows(snapshot, channel)
    if any(valid for valid, _ in windows):
        span = 512 << profile.zoom_shift
        for w, (valid, start) in enumerate(windows):
            if valid and start <= delay < start + span:
                return SEGMENT_BINS * w + ((delay - start) >> profile.zoom_shift)
        return None
    return delay >> profile.bin_shift


def classify(time, start_time, channel, snapshot, slot=0):
    """('gated' | 'oow' | bin) for an event of an open shot in `slot`."""
    profile = snapshot.profile
    delay = time - start_time
    if delay < 0 or not (profile.channel_mask >> channel) & 1:
        return "gated"
    if not selected(slot, snapshot.shifts[channel]):
        return "gated"
    if not profile.gate_start <= delay < profile.gate_end:
        return "gated"
    if is_aligned(snapshot, channel):
        aligned = delay + offset_ticks(snapshot.offsets[channel])
        if aligned < 0 or aligned >= profile.range_end:
            return "gated"
        return aligned >> profile.bin_shift
    b = bin_of(delay, channel, snapshot)
    return "oow" if b is None else b


class Ingress:
    """Attribution of markers and events to fired shots, in (cycle, order) sequence."""

    def __init__(self):
        self.unattributed = []  # cycles
        self.stray = []  # cycles

    def run(self, shots, inputs):
        """shots: dicts with trigger and close, in trigger order; inputs: (cycle, order, kind, a, b) with
        kind 'M' (a = start time) or 'E' (a = channel, b = time). Each shot gets start_time, events and
        missed."""
        markers = [item for item in inputs if item[2] == "M"]
        columns = [item[:2] + item[3:] for item in inputs if item[2] != "M"]
        events = np.array(columns, dtype=np.int64).reshape(-1, 4)
        self.run_columns(shots, markers, *events.T)

    def run_columns(self, shots, markers, cycle, order, channel, time):
        """run with the events as arrays of cycle, order, channel and time. Only markers change which
        shot is open, so they are replayed one by one and each event then goes to the shot of the last
        marker before it, while that shot's close has not passed."""
        for shot in shots:
            shot["events"] = []
            shot["start_time"] = None
            shot["missed"] = True
            shot["marker_cycle"] = None

        # markers
        waiting = []
        shot_index = 0
        opened = []  # (cycle, order, shot) of each marker that opened a shot
        for marker_cycle, marker_order, _, start, _ in sorted(markers, key=itemgetter(0, 1)):
            while shot_index < len(shots) and shots[shot_index]["trigger"] < marker_cycle:
                waiting.append(shots[shot_index])
                shot_index += 1
            waiting = [shot for shot in waiting if shot["close"] >= marker_cycle]
            if waiting:
                shot = waiting.pop(0)
                shot["start_time"] = start
                shot["marker_cycle"] = marker_cycle
                shot["missed"] = False
                opened.append((marker_cycle, marker_order, shot))
            else:
                self.stray.append(marker_cycle)

        # events, ordered by cycle then order as one key
        if len(cycle) and (cycle.min() < 0 or cycle.max() >= 1 << 31 or order.min() < 0 or order.max() >= 1 << 32):
            raise ValueError("ingress cycle or order out of the range of the sort key")
        sequence = np.lexsort((order, cycle))
        cycle, order, channel, time = cycle[sequence], order[sequence], channel[sequence], time[sequence]
        keys = cycle << 32 | (order + 1)
        marker_keys = np.array([c << 32 | (o + 1) for c, o, _ in opened], dtype=np.int64)
        closes = np.array([shot["close"] for _, _, shot in opened], dtype=np.int64)
        owner = np.searchsorted(marker_keys, keys, side="right") - 1
        attributed = owner >= 0
        attributed[attributed] = cycle[attributed] <= closes[owner[attributed]]
        self.unattributed += cycle[~attributed].tolist()

        # events of each opened shot, a run of the sequence
        taken = np.flatnonzero(attributed)
        bounds = np.searchsorted(owner[taken], np.arange(len(opened) + 1))
        for k, (_, _, shot) in enumerate(opened):
            rows = taken[bounds[k]:bounds[k + 1]]
            shot["events"] = list(zip(cycle[rows].tolist(), channel[rows].tolist(), time[rows].tolist()))


def pre_window_spans(snapshot):
    """Per channel, (window, low, high) delay spans of the pre-window counts."""
    spans = []
    for channel in range(NUM_CHANNELS):
        row = []
        if (snapshot.profile.channel_mask >> channel) & 1:
            for w, (valid, start) in enumerate(channel_windows(snapshot, channel)):
                span = pre_window_span(snapshot.profile, start)
                if valid and span:
                    row.append((w, start - span, start))
        spans.append(row)
    return spans


def count_pre_window(counts, spans, channel, delay, slot, snapshot):
    # the gate and the other window do not matter, since every detection leaves the SPAD dead
    if not selected(slot, snapshot.shifts[channel]):
        return
    for w, low, high in spans[channel]:
        if low <= delay < high:
            counts.pre_window[channel, w] = min(COUNT_MAX, counts.pre_window[channel, w] + 1)


# Outcome codes of classify_events, beside the bins
GATED = -1
OUT_OF_WINDOW = -2


def classify_events(delay, channel, slot, snapshot):
    """classify over arrays of events: the bin of each, or GATED or OUT_OF_WINDOW."""
    profile = snapshot.profile
    enabled = np.array([(profile.channel_mask >> c) & 1 for c in range(NUM_CHANNELS)], dtype=bool)
    period = np.array([1 << shift for shift in snapshot.shifts], dtype=np.int64)
    aligned_channel = np.array([is_aligned(snapshot, c) for c in range(NUM_CHANNELS)], dtype=bool)
    ticks = np.array([offset_ticks(snapshot.offsets[c]) for c in range(NUM_CHANNELS)], dtype=np.int64)
    windows = [channel_windows(snapshot, c) for c in range(NUM_CHANNELS)]
    valid = np.array([[v for v, _ in row] for row in windows], dtype=bool)
    start = np.array([[s for _, s in row] for row in windows], dtype=np.int64)
    windowed = valid.any(axis=1)

    outcome = np.full(delay.shape, GATED, dtype=np.int64)
    live = (delay >= 0) & enabled[channel] & (slot % period[channel] == 0)
    live &= (profile.gate_start <= delay) & (delay < profile.gate_end)

    # aligned coarse channels of a SPATIAL frame
    aligned = delay + ticks[channel]
    take = live & aligned_channel[channel] & (aligned >= 0) & (aligned < profile.range_end)
    outcome[take] = aligned[take] >> profile.bin_shift

    # coarse channels
    take = live & ~aligned_channel[channel] & ~windowed[channel]
    outcome[take] = delay[take] >> profile.bin_shift

    # windowed channels, the first window that holds the delay
    rest = live & ~aligned_channel[channel] & windowed[channel]
    outcome[rest] = OUT_OF_WINDOW
    span = 512 << profile.zoom_shift
    for w in reversed(range(NUM_WINDOWS)):
        low = start[channel, w]
        take = rest & valid[channel, w] & (low <= delay) & (delay < low + span)
        outcome[take] = SEGMENT_BINS * w + ((delay[take] - low[take]) >> profile.zoom_shift)
    return outcome


def accumulate(shots, snapshot, counts=None):
    """Gating and binning of the attributed events of one frame's shots."""
    counts = counts or FrameCounts()
    attributed = []
    for shot in shots:
        if shot["missed"]:
            counts.missed += 1
        else:
            attributed.append(shot)
    sizes = [len(shot["events"]) for shot in attributed]
    if not sum(sizes):
        return counts
    rows = chain.from_iterable(chain.from_iterable(shot["events"] for shot in attributed))
    events = np.fromiter(rows, dtype=np.int64, count=3 * sum(sizes)).reshape(-1, 3)  # cycle, channel, time
    channel = events[:, 1]
    delay = events[:, 2] - np.repeat([shot["start_time"] for shot in attributed], sizes)
    slot = np.repeat([shot.get("slot", 0) for shot in attributed], sizes)

    # pre-window counts, each saturating at 0xFFFF
    period = np.array([1 << shift for shift in snapshot.shifts], dtype=np.int64)
    chosen = slot % period[channel] == 0
    low = np.zeros((NUM_CHANNELS, NUM_WINDOWS), dtype=np.int64)
    high = np.zeros((NUM_CHANNELS, NUM_WINDOWS), dtype=np.int64)  # empty span where none
    for c, row in enumerate(pre_window_spans(snapshot)):
        for w, first, last in row:
            low[c, w], high[c, w] = first, last
    for w in range(NUM_WINDOWS):
        inside = chosen & (low[channel, w] <= delay) & (delay < high[channel, w])
        hits = np.bincount(channel[inside], minlength=NUM_CHANNELS)
        counts.pre_window[:, w] = np.minimum(COUNT_MAX, counts.pre_window[:, w] + hits)

    outcome = classify_events(delay, channel, slot, snapshot)
    counts.gated += int(np.count_nonzero(outcome == GATED))
    outside = outcome == OUT_OF_WINDOW
    counts.out_of_window += int(np.count_nonzero(outside))
    counts.oow_channel += np.bincount(channel[outside], minlength=NUM_CHANNELS)
    if OUT_OF_WINDOW_IN_ACCEPTED:
        counts.accepted += int(np.count_nonzero(outside))
    binned = outcome >= 0
    counts.accepted += int(np.count_nonzero(binned))
    np.add.at(counts.raw, (channel[binned], outcome[binned]), 1)
    counts.binned = (events[binned, 0], channel[binned], outcome[binned])
    return counts
