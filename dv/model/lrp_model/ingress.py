from dataclasses import dataclass, field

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
        inputs = sorted(inputs, key=lambda item: (item[0], item[1]))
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

        for cycle, _, kind, a, b in inputs:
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


def accumulate(shots, snapshot, counts=None):
    """Gating and binning of the attributed events of one frame's shots."""
    counts = counts or FrameCounts()
    spans = pre_window_spans(snapshot)
    for shot in shots:
        if shot["missed"]:
            counts.missed += 1
            continue
        slot = shot.get("slot", 0)
        for cycle, channel, time in shot["events"]:
            count_pre_window(counts, spans, channel, time - shot["start_time"], slot, snapshot)
            outcome = classify(time, shot["start_time"], channel, snapshot, slot)
            if outcome == "gated":
                counts.gated += 1
            elif outcome == "oow":
                counts.out_of_window += 1
                counts.oow_channel[channel] += 1
                if OUT_OF_WINDOW_IN_ACCEPTED:
                    counts.accepted += 1
            else:
                counts.accepted += 1
                counts.raw[channel, outcome] += 1
    return counts
