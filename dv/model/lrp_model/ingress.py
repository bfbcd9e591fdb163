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
    """Attribution of markers and events to fired shots, cycle by cycle."""

    def __init__(self):
        self.unattributed = []  # cycles
        self.stray = []  # cycles

    def run(self, shots, inputs):
        """shots: dicts with trigger and close, in trigger order; inputs: (cycle, order, kind, a, b) with
        kind 'M' (a = start time) or 'E' (a = channel, b = time). Each shot gets start_time, events and
        missed."""
        inputs = sorted(inputs, key=itemgetter(0, 1))
        for shot in shots:
            shot["events"] = []
            shot["start_time"] = None
            shot["missed"] = False
            shot["marker_cycle"] = None
        waiting = []
        open_shot = None
        shot_index = 0

        def expire(cycle):
            nonlocal open_shot
            if open_shot is not None and open_shot["close"] < cycle:
                open_shot = None
            keep = []
            for shot in waiting:
                if shot["close"] < cycle:
                    shot["missed"] = True
                else:
                    keep.append(shot)
            waiting[:] = keep

        now = None
        for cycle, _, kind, a, b in inputs:
            # shots join and expire once per cycle, since a marker opens only a shot that is live
            if cycle != now:
                now = cycle
                while shot_index < len(shots) and shots[shot_index]["trigger"] < cycle:
                    waiting.append(shots[shot_index])
                    shot_index += 1
                expire(cycle)
            if kind == "M":
                if waiting:
                    open_shot = waiting.pop(0)
                    open_shot["start_time"] = a
                    open_shot["marker_cycle"] = cycle
                else:
                    self.stray.append(cycle)
            elif open_shot is None:
                self.unattributed.append(cycle)
            else:
                open_shot["events"].append((cycle, a, b))

        for shot in waiting + shots[shot_index:]:
            shot["missed"] = True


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
    return counts
