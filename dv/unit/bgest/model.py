#!/usr/bin/env python3
import argparse
import math
import os

import numpy as np

NUM_CHANNELS = 64
NUM_BINS = 1024
BINS_PER_GROUP = 4
SEGMENT_BINS = 512
COUNT_MAX = 0xFFFF
VALUE_FRAC_BITS = 8
VALUE_MAX = (1 << 26) - 1
AMBIENT_FRAC_BITS = 16
AMBIENT_MAX = (1 << 34) - 1
OOW_MAX = (1 << 24) - 1
LN2_Q16 = 45426
MIN_OOW_SPAN = 256
PREWIN_MAX = 0xFFFF
SPREAD_FRAC_BITS = 16
LIVE_FRAC_BITS = 8  # W, D, D' and E
LOG_INPUT_MAX = (1 << 24) - 1
NUM_SHIFTS = 8
RATED_EVENTS_PER_SHOT = 16
LOW_AMBIENT = 0.07  # counts per bin per frame


# FIXED-POINT LOG2 AND CORRECTION

LOG_TABLE = [math.floor((1 << 20) * math.log2(1 + k / 512) + 0.5) for k in range(513)]
log_entries_read = set()


def log2_fixed(x):
    assert 1 <= x <= LOG_INPUT_MAX
    e = x.bit_length() - 1
    f = ((x << (15 - e)) if e <= 15 else (x >> (e - 15))) & 0x7FFF
    k = f >> 6
    r = f & 0x3F
    log_entries_read.add(k)
    return (e << 20) + LOG_TABLE[k] + (((LOG_TABLE[k + 1] - LOG_TABLE[k]) * r) >> 6)


def log2_inputs(rng):
    """Every x below 2^16, then for each exponent e from 16 to 23 every 15-bit fraction f.

    The bits below f do not enter L(x). They are drawn at random, all zeros or all ones."""
    inputs = list(range(1, COUNT_MAX + 1))
    for e in range(16, 24):
        dropped = e - 15
        for f in range(1 << 15):
            kind = f % 3
            if kind == 0:
                low = int(rng.integers(0, 1 << dropped))
            else:
                low = 0 if kind == 1 else (1 << dropped) - 1
            inputs.append((1 << e) | (f << dropped) | low)
    inputs.append(LOG_INPUT_MAX)
    assert len(set(inputs)) == len(inputs) and max(inputs) == LOG_INPUT_MAX
    return inputs


def correct(hist, shots, tau, shares=None):
    """Returns corrected values, the clamp flag and the float64 errors of unclamped bins.

    shares, when given, holds the pre-window share R[i] with 8 fraction bits that adds to each
    window sum."""
    one = 1 << LIVE_FRAC_BITS
    values = []
    clamped = False
    errors = []
    prefix = np.concatenate(([0], np.cumsum(hist, dtype=np.int64)))
    for i, h in enumerate(hist):
        low = 0 if tau == 0 else max(0, i - tau)
        window = int(prefix[i] - prefix[low]) << LIVE_FRAC_BITS
        if shares is not None:
            window += shares[i]
        live = max((shots << LIVE_FRAC_BITS) - window, one)
        escape = live - (int(h) << LIVE_FRAC_BITS)
        bin_clamped = escape < one
        if bin_clamped:
            escape = one
            clamped = True
        c = (shots * (log2_fixed(live) - log2_fixed(escape)) * LN2_Q16 + (1 << 27)) >> 28
        c = min(VALUE_MAX, c)
        values.append(c)
        if not bin_clamped and c < VALUE_MAX:
            exact = shots * (math.log(live) - math.log(escape))
            errors.append((c / (1 << VALUE_FRAC_BITS) - exact, exact))
    return values, clamped, errors


def pre_window_span(tau_f, zoom_shift, start):
    return min(tau_f << zoom_shift, start)


def pre_window_shares(tau_f, zoom_shift, start, count):
    """R_w[i] of one segment with 8 fraction bits, from the pre-window count spread evenly
    over its span."""
    span = pre_window_span(tau_f, zoom_shift, start)
    spread = -(-(count << SPREAD_FRAC_BITS) // span) if span > 0 else 0
    assert spread < (1 << 32)
    shares = [0] * SEGMENT_BINS
    for i in range(min(tau_f, SEGMENT_BINS)):
        shares[i] = ((spread * min((tau_f - i) << zoom_shift, span))
                     >> (SPREAD_FRAC_BITS - LIVE_FRAC_BITS))
    if span > 0:
        assert 0 <= shares[0] - (count << LIVE_FRAC_BITS) <= 3
    return shares


def channel_shots(frame, channel):
    """S_c, the close's count for the channel's shift."""
    return frame["counts"][frame["shifts"][channel]]


def all_fired_counts(shots):
    """count[s] of a frame whose every slot fired, ceil(shots / 2^s)."""
    return [-(-shots >> s) for s in range(NUM_SHIFTS)]


def fired_counts(fired):
    """count[s] of a frame, the fired slots n with n mod 2^s = 0."""
    return [sum(1 for n, hit in enumerate(fired) if hit and n % (1 << s) == 0)
            for s in range(NUM_SHIFTS)]


def correct_fine(frame, channel, hist):
    """Fine-window correction, segment by segment with tau_f."""
    values = []
    clamped = False
    for window in range(2):
        valid, start = frame["windows"][channel][window]
        count = frame["prewin"][channel][window]
        assert valid or count == 0
        shares = pre_window_shares(frame["tau_f"], frame["zoom_shift"], start, count)
        segment = hist[window * SEGMENT_BINS:(window + 1) * SEGMENT_BINS]
        segment_values, segment_clamped, _ = correct(segment, channel_shots(frame, channel),
                                                     frame["tau_f"], shares)
        values += segment_values
        clamped = clamped or segment_clamped
    return values, clamped


# HISTOGRAMS

def dead_time_histogram(rng, rates, shots, tau, first_photon):
    """Detections of a SPAD that is dead for tau bins after each detection."""
    hist = np.zeros(NUM_BINS, dtype=np.int64)
    dead_until = np.full(shots, -1, dtype=np.int64)
    hit_probability = 1.0 - np.exp(-rates)
    for i in range(NUM_BINS):
        arrived = rng.random(shots) < hit_probability[i]
        detected = arrived & (dead_until < i)
        hist[i] = int(detected.sum())
        dead_until[detected] = NUM_BINS if first_photon else i + tau
    return hist


def echo_rates(rng, ambient):
    rates = np.full(NUM_BINS, ambient)
    bins = np.arange(NUM_BINS)
    for _ in range(rng.integers(1, 4)):
        centre = rng.integers(20, NUM_BINS - 20)
        width = rng.uniform(1.0, 4.0)
        peak = rng.uniform(0.05, 0.6)
        rates += peak * np.exp(-0.5 * ((bins - centre) / width) ** 2)
    return rates


# AMBIENT

def out_of_window_span(gate_start, gate_end, windows, zoom_shift):
    covered = np.zeros(1 << 16, dtype=bool)
    for valid, start in windows:
        if valid:
            covered[start:start + (SEGMENT_BINS << zoom_shift)] = True
    return int(np.count_nonzero(~covered[gate_start:gate_end]))


def ambient_level(frame, channel, values):
    if not frame["windowed"][channel]:
        start = frame["ambient_start"]
        length = frame["ambient_length"]
        return (sum(values[start:start + length]) << 8) // length
    windows = frame["windows"][channel]
    span = out_of_window_span(frame["gate_start"], frame["gate_end"], windows,
                              frame["zoom_shift"])
    if span >= MIN_OOW_SPAN:
        count = frame["oow"][channel]
        if frame["fine"]:
            delta = frame["tau_f"] << frame["zoom_shift"]
            shots = channel_shots(frame, channel)
            # Python integers, so S * U, N * Delta and the dividend never wrap
            assert all(type(v) is int for v in (count, shots, span, delta))
            divisor = max(1, shots * span - count * delta)
            return min(AMBIENT_MAX, ((count * shots) << (16 + frame["zoom_shift"])) // divisor)
        assert type(count) is int and type(span) is int
        return min(AMBIENT_MAX, (count << (16 + frame["zoom_shift"])) // span)
    blocks = []
    for window, (valid, _) in enumerate(windows):
        if valid:
            for block in range(8):
                first = window * SEGMENT_BINS + block * 64
                blocks.append(sum(values[first:first + 64]) << 2)
    return min(blocks)


# FRAMES

def new_frame(buffer, shots, pileup, tau, zoom=False, zoom_shift=0, gate=(0, 1 << 14),
              ambient=(0, NUM_BINS), fine=False, tau_f=0):
    return {
        "fine": int(fine),
        "tau_f": tau_f,
        "prewin": [[0, 0] for _ in range(NUM_CHANNELS)],
        "buffer": buffer,
        "shots": shots,
        "counts": all_fired_counts(shots),
        "shifts": [0] * NUM_CHANNELS,
        "pileup": int(pileup),
        "tau": tau,
        "zoom": int(zoom),
        "zoom_shift": zoom_shift,
        "gate_start": gate[0],
        "gate_end": gate[1],
        "ambient_start": ambient[0],
        "ambient_length": ambient[1],
        "windows": [[(0, 0), (0, 0)] for _ in range(NUM_CHANNELS)],
        "oow": [0] * NUM_CHANNELS,
        "channels": [],  # (channel, histogram, saturated beat or -1)
    }


def build_frames(rng):
    frames = []

    # Rated load: 400 shots, first-photon form with tau 0, then dead times of 8 and 127 bins at
    # 16 ambient events per shot.
    for buffer, tau, ambient in ((0, 0, (0, 100)), (1, 8, (900, 124)), (0, 127, (5, 1019))):
        frame = new_frame(buffer, 400, True, tau, ambient=ambient)
        for channel in range(8):
            if tau == 0:
                rates = echo_rates(rng, rng.uniform(0.0005, 0.003))
            else:
                rates = echo_rates(rng, RATED_EVENTS_PER_SHOT / NUM_BINS)
            hist = dead_time_histogram(rng, rates, 400, tau, tau == 0)
            frame["channels"].append((channel * 8 + 3, hist, -1))
        if tau == 0:
            # Clamp case: 16 events per shot under the first-photon form.
            hist = rng.poisson(16 * 400 / NUM_BINS, NUM_BINS)
            frame["channels"].append((62, hist, -1))
        frame["stats_key"] = f"tau {tau}"
        frames.append(frame)

    # Zoom frame: windowed channels with U above and below 256, and coarse channels corrected.
    frame = new_frame(1, 400, True, 8, zoom=True, zoom_shift=2, gate=(1000, 9000),
                      ambient=(10, 50))
    width = SEGMENT_BINS << 2
    layouts = [
        [(1, 2000), (0, 0)],  # one window inside the gate
        [(1, 1000), (1, 1000 + width)],  # adjacent windows from the gate start
        [(1, 900), (1, 8000)],  # windows across both gate edges
        [(1, 3000), (1, 3500)],  # overlapping windows
        [(0, 0), (1, 7000)],  # window 1 alone, past the gate end
        [(1, 5000), (1, 5000)],  # one window twice
        [(0, 0), (0, 0)],  # no window, so coarse and corrected
        [(1, 0), (1, 16383)],  # window 1 wholly past the gate
    ]
    for index, windows in enumerate(layouts):
        channel = index * 7 + 1
        frame["windows"][channel] = windows
        frame["oow"][channel] = int(rng.integers(0, 200000))
        if any(valid for valid, _ in windows):
            hist = rng.poisson(rng.uniform(1, 40), NUM_BINS)
            hist[rng.integers(0, NUM_BINS)] += 3000
        else:
            hist = dead_time_histogram(rng, echo_rates(rng, 0.015), 400, 8, False)
        frame["channels"].append((channel, hist, 77 if index == 3 else -1))
    # Both windows past the gate end, a level below 1/16 count per bin, the largest count
    extra = {
        58: ([(1, 7500), (1, 8000)], int(rng.integers(0, 200000))),
        60: ([(1, 2000), (0, 0)], 3),
        63: ([(1, 2000), (0, 0)], OOW_MAX),
    }
    for channel, (windows, count) in extra.items():
        frame["windows"][channel] = windows
        frame["oow"][channel] = count
        frame["channels"].append((channel, rng.poisson(5, NUM_BINS), -1))
    frames.append(frame)

    # Full frame without correction, large counts and the widest ambient window.
    frame = new_frame(0, 400, False, 0, ambient=(0, NUM_BINS))
    for channel in range(NUM_CHANNELS):
        if channel % 5 == 0:
            hist = np.full(NUM_BINS, COUNT_MAX, dtype=np.int64)
        else:
            hist = rng.integers(0, COUNT_MAX + 1, NUM_BINS)
        frame["channels"].append((channel, hist, int(rng.integers(0, 256)) if channel % 9 == 0 else -1))
    frames.append(frame)

    # Zoom frame at the widest window around U = 256, with no shot fired.
    frame = new_frame(1, 0, True, 3, zoom=True, zoom_shift=3, gate=(0, 4200),
                      ambient=(0, 1))
    layouts = {
        5: [(1, 0), (0, 0)],  # U = 104
        6: [(0, 0), (1, 100)],  # U = 104
        9: [(1, 4000), (1, 0)],  # U = 0
        11: [(1, 256), (0, 0)],  # U = 256
        14: [(0, 0), (1, 256)],  # U = 256, level above the cap
        12: [(0, 0), (1, 257)],  # U = 257
        13: [(1, 255), (0, 0)],  # U = 255
    }
    for channel, windows in layouts.items():
        frame["windows"][channel] = windows
        frame["oow"][channel] = int(rng.integers(0, 5000))
    frame["oow"][14] = OOW_MAX
    for channel in (5, 6, 9, 10, 11, 12, 13, 14):
        hist = rng.poisson(2, NUM_BINS)
        frame["channels"].append((channel, hist, -1))
    frames.append(frame)

    # Short dead times, other quarter offsets and the saturated value.
    for buffer, tau in ((0, 1), (1, 2), (0, 3), (1, 4), (0, 5), (1, 31), (0, 64), (1, 100)):
        frame = new_frame(buffer, 400, True, tau, ambient=(int(rng.integers(0, 512)), 300))
        for channel in range(3):
            rates = echo_rates(rng, rng.uniform(0.005, 0.02))
            hist = dead_time_histogram(rng, rates, 400, tau, False)
            frame["channels"].append((channel + 20, hist, -1))
        frames.append(frame)
    # Values past 2^22 - 1, clamped and unclamped
    frame = new_frame(0, COUNT_MAX, True, 0, ambient=(0, 16))
    hist = np.zeros(NUM_BINS, dtype=np.int64)
    hist[0] = COUNT_MAX
    frame["channels"].append((0, hist, -1))
    hist = np.zeros(NUM_BINS, dtype=np.int64)
    hist[0] = 65000
    hist[8] = 20
    frame["channels"].append((1, hist, -1))
    frames.append(frame)

    # 401 to 1,023 shots, so that D' and E pass 511 and read every log2 table entry. The
    # staircase gives D' = 1023 - i under the first-photon form.
    frame = new_frame(1, 1023, True, 0, ambient=(0, 1000))
    hist = np.ones(NUM_BINS, dtype=np.int64)
    hist[-1] = 0
    frame["channels"].append((7, hist, -1))
    rates = echo_rates(rng, 0.002)
    frame["channels"].append((8, dead_time_histogram(rng, rates, 1023, 0, True), -1))
    frames.append(frame)
    for buffer, tau in ((0, 8), (1, 127)):
        shots = int(rng.integers(401, 1024))
        frame = new_frame(buffer, shots, True, tau, ambient=(200, 600))
        for channel in range(3):
            rates = echo_rates(rng, RATED_EVENTS_PER_SHOT / NUM_BINS)
            hist = dead_time_histogram(rng, rates, shots, tau, False)
            frame["channels"].append((channel * 21 + 2, hist, -1))
        frames.append(frame)

    # Low ambient, about 0.07 counts per bin per frame, with and without correction
    for buffer, pileup in ((0, True), (1, False)):
        frame = new_frame(buffer, 400, pileup, 8, ambient=(0, NUM_BINS))
        for channel in range(4):
            hist = rng.poisson(LOW_AMBIENT, NUM_BINS)
            hist[rng.integers(20, NUM_BINS - 20)] += int(rng.integers(5, 60))
            frame["channels"].append((channel * 9 + 4, hist, -1))
        frames.append(frame)
    return frames


# FINE-WINDOW FRAMES

def fine_histogram(rng, shots, tau_f, windows):
    if rng.random() < 0.2:
        hist = rng.poisson(rng.uniform(0.0, 3.0), NUM_BINS)
    elif shots <= 1023:
        rates = echo_rates(rng, rng.uniform(0.001, 0.02))
        hist = dead_time_histogram(rng, rates, shots, tau_f, False)
    else:
        rates = echo_rates(rng, rng.uniform(0.001, 0.02))
        hist = rng.poisson(rates * shots)
    hist = np.minimum(hist, COUNT_MAX)
    for window, (valid, _) in enumerate(windows):
        if not valid and any(v for v, _ in windows):
            hist[window * SEGMENT_BINS:(window + 1) * SEGMENT_BINS] = 0
    return hist


def pre_window_count(rng, shots):
    kind = rng.integers(0, 5)
    if kind == 0:
        return 0
    if kind == 1:
        return PREWIN_MAX
    if kind == 2:
        return min(PREWIN_MAX, shots + int(rng.integers(1, 3000)))
    if kind == 3:
        return int(rng.integers(0, shots + 1))
    return int(rng.integers(0, PREWIN_MAX + 1))


def window_start(rng, reach):
    kind = rng.integers(0, 3)
    if kind == 0:
        return 0
    if kind == 1 and reach > 1:
        return int(rng.integers(1, reach))  # span clipped at delay 0
    return int(rng.integers(reach, 1 << 14))


def fine_windows(rng, reach):
    kind = rng.integers(0, 4)
    if kind == 0:
        return [(1, window_start(rng, reach)), (0, 0)]
    if kind == 1:
        return [(0, 0), (1, window_start(rng, reach))]
    return [(1, window_start(rng, reach)), (1, window_start(rng, reach))]


def out_of_window_count(rng):
    kind = rng.integers(0, 4)
    if kind == 0:
        return int(rng.integers(0, 20))
    if kind == 1:
        return OOW_MAX
    return int(rng.integers(0, 200000))


def build_fine_frames(rng):
    frames = []
    # (shots, tau_f, zoom_shift, gate, coarse pile-up, channels)
    plans = [
        (400, 1, 0, (0, 1 << 14), True, list(range(0, 8)) + [8]),
        (1, 127, 3, (0, 1 << 14), True, list(range(20, 28)) + [40, 45]),
        (4, 127, 0, (100, 9000), False, list(range(30, 36)) + [37, 63]),
        (2, int(rng.integers(2, 127)), 1, (0, 12000), True, list(range(50, 58))),
        (3, 127, 2, (500, 1 << 14), True, [1, 2, 3, 10, 11]),
        (COUNT_MAX, 64, 3, (0, 1 << 14), True, [5, 6, 7, 8]),
        (1000, 100, 1, (0, 1 << 14), True, list(range(NUM_CHANNELS))),
        (0, 5, 0, (0, 1 << 14), True, [12, 13, 14]),
    ]
    for index, (shots, tau_f, zoom_shift, gate, pileup, channels) in enumerate(plans):
        frame = new_frame(index % 2, shots, pileup, int(rng.integers(0, 128)), zoom=True,
                          zoom_shift=zoom_shift, gate=gate, ambient=(0, 64), fine=True,
                          tau_f=tau_f)
        reach = tau_f << zoom_shift
        for position, channel in enumerate(channels):
            if position == len(channels) // 2 and index != 6:
                windows = [(0, 0), (0, 0)]  # coarse channel in a fine frame
            else:
                windows = fine_windows(rng, reach)
            frame["windows"][channel] = windows
            frame["oow"][channel] = out_of_window_count(rng)
            frame["prewin"][channel] = [pre_window_count(rng, shots) if valid else 0
                                        for valid, _ in windows]
            hist = fine_histogram(rng, shots, tau_f, windows)
            saturated_beat = int(rng.integers(0, 256)) if rng.random() < 0.1 else -1
            frame["channels"].append((channel, hist, saturated_beat))
        frames.append(frame)

    # Out-of-window spans below 256, so the level is the least block of corrected values
    frame = new_frame(len(frames) % 2, 400, True, 8, zoom=True, zoom_shift=2, gate=(2000, 2600),
                      ambient=(0, 64), fine=True, tau_f=127)
    layouts = {
        16: [(1, 1000), (0, 0)],  # U = 0
        17: [(1, 2200), (0, 0)],  # U = 200
        18: [(0, 0), (1, 2345)],  # U = 345
        19: [(1, 1800), (1, 2300)],  # U = 0 across two windows
    }
    for channel, windows in layouts.items():
        frame["windows"][channel] = windows
        frame["oow"][channel] = out_of_window_count(rng)
        frame["prewin"][channel] = [pre_window_count(rng, 400) if valid else 0
                                    for valid, _ in windows]
        frame["channels"].append((channel, fine_histogram(rng, 400, 127, windows), -1))
    frames.append(frame)
    return frames


def build_mixed_frames(rng):
    # FINE_PILEUP acts only on the windowed channels of a zoom frame, so the coarse frames that
    # set it and the zoom frames that clear it give the results of release 1.0 between fine
    # frames. Their snapshots still hold valid windows and pre-window counts.
    frames = []
    for index, fine in enumerate(build_fine_frames(rng)):
        frames.append(fine)
        zoom = index % 2 == 1
        tau = int(rng.integers(1, 128))
        frame = new_frame(0, 400, True, tau, zoom=zoom, zoom_shift=int(rng.integers(0, 4)),
                          ambient=(int(rng.integers(0, 512)), 256), fine=not zoom,
                          tau_f=int(rng.integers(1, 128)))
        first = int(rng.integers(0, NUM_CHANNELS - 6))
        channels = list(range(first, first + 5)) + ([NUM_CHANNELS - 1] if index % 3 == 0 else [])
        for position, channel in enumerate(channels):
            windows = fine_windows(rng, frame["tau_f"] << frame["zoom_shift"])
            if zoom and position == 2:
                windows = [(0, 0), (0, 0)]
            frame["windows"][channel] = windows
            frame["oow"][channel] = out_of_window_count(rng)
            frame["prewin"][channel] = [pre_window_count(rng, 400) if valid else 0
                                        for valid, _ in windows]
            if zoom and any(valid for valid, _ in windows):
                hist = rng.poisson(rng.uniform(1, 40), NUM_BINS)
            else:
                hist = dead_time_histogram(rng, echo_rates(rng, 0.015), 400, tau, False)
            frame["channels"].append((channel, hist, -1))
        frames.append(frame)
    # The testbench reuses a buffer's snapshot two frames later, so buffers alternate.
    for index, frame in enumerate(frames):
        frame["buffer"] = index % 2
    return frames


# FINE-WINDOW SHARE FRAMES

SHARE_GATE = 2000  # ticks


def share_timeline(rng, shots, tau_f, starts):
    """Detections per tick over the gate of one channel. Ambient detections are spread over the
    gate and each window has a return in its first tau_f bins. The SPAD is dead for tau_f ticks
    after each detection."""
    rates = np.full(SHARE_GATE, rng.uniform(0.5, 2.5) / SHARE_GATE)
    ticks = np.arange(SHARE_GATE)
    for start in starts:
        centre = start + rng.uniform(2.0, tau_f - 3.0)
        width = rng.uniform(1.0, 3.0)
        pulse = np.exp(-0.5 * ((ticks - centre) / width) ** 2)
        rates += rng.uniform(0.2, 0.6) * pulse / pulse.sum()
    detections = np.zeros(SHARE_GATE, dtype=np.int64)
    dead_until = np.full(shots, -1, dtype=np.int64)
    hit_probability = 1.0 - np.exp(-rates)
    for tick in range(SHARE_GATE):
        detected = (rng.random(shots) < hit_probability[tick]) & (dead_until < tick)
        detections[tick] = int(detected.sum())
        dead_until[detected] = tick + tau_f
    return detections


def build_share_frames(rng):
    """Low shot counts with returns in the first tau_f bins of windows that start at tau_f or
    later, so that every share R_w[i] below tau_f has a fraction."""
    frames = []
    for index, (shots, tau_f) in enumerate(((25, 20), (31, 37), (40, 48), (33, 60), (28, 41))):
        frame = new_frame(index % 2, shots, True, int(rng.integers(0, 128)), zoom=True,
                          zoom_shift=0, gate=(0, SHARE_GATE), ambient=(0, 64), fine=True,
                          tau_f=tau_f)
        for channel in range(index, NUM_CHANNELS, 4):
            first = int(rng.integers(tau_f, 400))
            starts = [first, int(rng.integers(first + SEGMENT_BINS, 1400))]
            detections = share_timeline(rng, shots, tau_f, starts)
            hist = np.zeros(NUM_BINS, dtype=np.int64)
            covered = np.zeros(SHARE_GATE, dtype=bool)
            for window, start in enumerate(starts):
                hist[window * SEGMENT_BINS:(window + 1) * SEGMENT_BINS] = \
                    detections[start:start + SEGMENT_BINS]
                covered[start:start + SEGMENT_BINS] = True
            frame["windows"][channel] = [(1, start) for start in starts]
            frame["prewin"][channel] = [int(detections[start - tau_f:start].sum())
                                        for start in starts]
            frame["oow"][channel] = int(detections[~covered].sum())
            frame["channels"].append((channel, hist, -1))
        frames.append(frame)
    return frames


def share_accuracy(frame, channel, hist, values):
    """Largest error in counts of the corrected values below tau_f against float64 math with
    the share spread evenly and not rounded. The whole-count share is given for comparison."""
    tau_f = frame["tau_f"]
    shots = channel_shots(frame, channel)
    largest = {"fraction": 0.0, "whole": 0.0}
    for window in range(2):
        _, start = frame["windows"][channel][window]
        count = frame["prewin"][channel][window]
        span = pre_window_span(tau_f, frame["zoom_shift"], start)
        segment = hist[window * SEGMENT_BINS:(window + 1) * SEGMENT_BINS]
        shares = pre_window_shares(tau_f, frame["zoom_shift"], start, count)
        for i in range(tau_f):
            window_sum = sum(segment[max(0, i - tau_f):i])
            share = count * min(tau_f - i, span) / span
            live = max(shots - window_sum - share, 1.0)
            escape = live - segment[i]
            whole_live = max(shots - window_sum - (shares[i] >> LIVE_FRAC_BITS), 1)
            whole_escape = whole_live - segment[i]
            if escape < 1 or whole_escape < 1:
                continue
            exact = shots * math.log(live / escape)
            whole = (shots * (log2_fixed(whole_live << LIVE_FRAC_BITS) -
                              log2_fixed(whole_escape << LIVE_FRAC_BITS)) * LN2_Q16
                     + (1 << 27)) >> 28
            value = values[window * SEGMENT_BINS + i]
            largest["fraction"] = max(largest["fraction"],
                                      abs(value / (1 << VALUE_FRAC_BITS) - exact))
            largest["whole"] = max(largest["whole"], abs(whole / (1 << VALUE_FRAC_BITS) - exact))
    return largest


# ADAPTIVE SHOT COUNTS

def adapt_frame(rng, frame, fired, channels, histogram):
    """Gives the frame its slots' counts and each channel a shift, then draws the channel's
    histogram, pre-window and out-of-window counts for its own fired shots S_c."""
    frame["counts"] = fired_counts(fired)
    for channel, shift in channels:
        frame["shifts"][channel] = shift
        shots = channel_shots(frame, channel)
        windows = frame["windows"][channel]
        if frame["zoom"] and any(valid for valid, _ in windows):
            frame["oow"][channel] = out_of_window_count(rng)
            frame["prewin"][channel] = [pre_window_count(rng, shots) if valid else 0
                                        for valid, _ in windows]
        hist = histogram(shots, windows) if shots else np.zeros(NUM_BINS, dtype=np.int64)
        frame["channels"].append((channel, hist, -1))
    return frame


def build_adapt_frames(rng):
    frames = []

    def coarse(tau, first_photon):
        def histogram(shots, windows):
            rates = echo_rates(rng, rng.uniform(0.002, RATED_EVENTS_PER_SHOT / NUM_BINS))
            return dead_time_histogram(rng, rates, shots, tau, first_photon)
        return histogram

    def fine(tau_f):
        def histogram(shots, windows):
            return fine_histogram(rng, shots, tau_f, windows)
        return histogram

    # Every slot fired, shots not a multiple of any 2^s, every shift twice
    frame = new_frame(0, 1001, True, 8, ambient=(100, 500))
    channels = [(channel, channel % NUM_SHIFTS) for channel in range(0, NUM_CHANNELS, 4)]
    frames.append(adapt_frame(rng, frame, [True] * 1001, channels, coarse(8, False)))

    # First-photon form with one slot in five refused, random shifts
    frame = new_frame(1, 777, True, 0, ambient=(0, NUM_BINS))
    fired = [bool(rng.random() >= 0.2) for _ in range(777)]
    channels = [(channel, int(rng.integers(0, NUM_SHIFTS))) for channel in range(3, 64, 5)]
    frames.append(adapt_frame(rng, frame, fired, channels, coarse(0, True)))

    # Three slots with slot 0 refused, so S_c is 2, 1 and then 0 from shift 2 up
    frame = new_frame(0, 3, True, 4, ambient=(0, 64))
    channels = [(channel, shift) for channel, shift in zip(range(10, 18), range(NUM_SHIFTS))]
    frames.append(adapt_frame(rng, frame, [False, True, True], channels, coarse(4, False)))

    # Fine-window frame with mixed shifts, one coarse channel among them
    tau_f, zoom_shift = 30, 1
    frame = new_frame(1, 1000, True, 12, zoom=True, zoom_shift=zoom_shift, gate=(0, 1 << 14),
                      ambient=(0, 64), fine=True, tau_f=tau_f)
    fired = [bool(rng.random() >= 0.05) for _ in range(1000)]
    channels = []
    for channel in range(20, 36):
        if channel != 27:
            frame["windows"][channel] = fine_windows(rng, tau_f << zoom_shift)
        channels.append((channel, int(rng.integers(0, NUM_SHIFTS))))
    frames.append(adapt_frame(rng, frame, fired, channels, fine(tau_f)))

    # Every multiple of 32 refused, so S_c is 0 from shift 5 up. The pre-window and
    # out-of-window counts of those channels are not zero, and the formulas must still give 0.
    tau_f, zoom_shift = 127, 2
    frame = new_frame(0, 100, True, 7, zoom=True, zoom_shift=zoom_shift, gate=(0, 12000),
                      ambient=(0, 64), fine=True, tau_f=tau_f)
    fired = [n % 32 != 0 for n in range(100)]
    channels = []
    for channel, shift in zip(range(40, 56), list(range(NUM_SHIFTS)) * 2):
        if channel not in (44, 52):
            frame["windows"][channel] = fine_windows(rng, tau_f << zoom_shift)
        channels.append((channel, shift))
    frames.append(adapt_frame(rng, frame, fired, channels, fine(tau_f)))
    for channel, shift in channels:
        if frame["counts"][shift] == 0:
            frame["oow"][channel] = int(rng.integers(1, 5000))
            frame["prewin"][channel] = [int(rng.integers(1, 100)) if valid else 0
                                        for valid, _ in frame["windows"][channel]]

    # Zoom frame without FINE_PILEUP: windowed levels need no S_c, coarse channels do
    frame = new_frame(1, 513, True, 16, zoom=True, zoom_shift=0, gate=(0, 1 << 14),
                      ambient=(0, 200))
    channels = []
    for channel in range(60, 64):
        if channel % 2:
            frame["windows"][channel] = [(1, int(rng.integers(0, 8000))), (0, 0)]
        channels.append((channel, int(rng.integers(1, NUM_SHIFTS))))
    frames.append(adapt_frame(rng, frame, [True] * 513, channels, coarse(16, False)))

    # Every channel, for the full-rate run
    frame = new_frame(0, 2047, True, 20, ambient=(0, 300))
    fired = [bool(rng.random() >= 0.01) for _ in range(2047)]
    channels = [(channel, int(rng.integers(0, NUM_SHIFTS))) for channel in range(NUM_CHANNELS)]

    def poisson(shots, windows):
        return np.minimum(rng.poisson(echo_rates(rng, 0.01) * shots / 40), COUNT_MAX)
    frames.append(adapt_frame(rng, frame, fired, channels, poisson))
    return frames


class AdaptStats:
    """Corners of the shifts that the frames must reach."""

    def __init__(self):
        self.seen = set()

    def record(self, frame, channel, windowed):
        shift = frame["shifts"][channel]
        shots = channel_shots(frame, channel)
        kind = "fine" if windowed and frame["fine"] else "windowed" if windowed else "coarse"
        self.seen.add(("shift", shift))
        if shots == 0:
            self.seen.add(("no shots", kind))
        if frame["shots"] % (1 << shift):
            self.seen.add(("shots not a multiple", shift))
        if shots != -(-frame["shots"] >> shift):
            self.seen.add(("refused slots", kind))

    def check(self):
        wanted = {("shift", s) for s in range(NUM_SHIFTS)}
        wanted |= {("shots not a multiple", s) for s in range(1, NUM_SHIFTS)}
        wanted |= {("no shots", "coarse"), ("no shots", "fine"), ("refused slots", "coarse"),
                   ("refused slots", "fine")}
        missing = wanted - self.seen
        assert not missing, f"shift corners not reached: {sorted(missing)}"
        print(f"model: {len(self.seen)} shift corners reached")


def windowed_flags(frame):
    return [bool(frame["zoom"]) and any(valid for valid, _ in frame["windows"][channel])
            for channel in range(NUM_CHANNELS)]


class FineStats:
    """Corners that the fine-window frames must reach."""

    def __init__(self):
        self.seen = set()
        self.channels = 0
        self.clamped = 0

    def record(self, frame, channel, hist, clamped):
        self.channels += 1
        self.clamped += int(clamped)
        shots = frame["shots"]
        reach = frame["tau_f"] << frame["zoom_shift"]
        self.seen.add(("tau_f", frame["tau_f"]))
        self.seen.add(("zoom_shift", frame["zoom_shift"]))
        if 1 <= shots <= 4:
            self.seen.add(("few shots", shots))
        if shots >= 400:
            self.seen.add(("many shots",))
        for (valid, start), count in zip(frame["windows"][channel], frame["prewin"][channel]):
            if not valid:
                continue
            if count == 0:
                self.seen.add(("count zero",))
            if count == PREWIN_MAX:
                self.seen.add(("count saturated",))
            if count > shots:
                self.seen.add(("count above shots",))
            if start == 0:
                self.seen.add(("start zero",))
            elif start < reach:
                self.seen.add(("start inside span",))
            else:
                self.seen.add(("start far",))
        span = out_of_window_span(frame["gate_start"], frame["gate_end"],
                                  frame["windows"][channel], frame["zoom_shift"])
        if span >= MIN_OOW_SPAN:
            count = frame["oow"][channel]
            if shots * span - count * reach <= 0:
                self.seen.add(("difference clamped at 1",))
            else:
                self.seen.add(("difference positive",))
        else:
            self.seen.add(("least block",))

    def check(self):
        wanted = {("tau_f", 1), ("tau_f", 127), ("count zero",), ("count saturated",),
                  ("count above shots",), ("start zero",), ("start inside span",),
                  ("start far",), ("many shots",), ("difference clamped at 1",),
                  ("difference positive",), ("least block",)}
        wanted |= {("zoom_shift", z) for z in range(4)}
        wanted |= {("few shots", s) for s in range(1, 5)}
        missing = wanted - self.seen
        assert not missing, f"fine-window corners not reached: {sorted(missing)}"
        print(f"model: {self.channels} fine-window channels, {self.clamped} clamped, "
              f"{len(self.seen)} corners reached")


# GATES PAST 2^14 TICKS

GATE_END_MAX = (1 << 15) - 1  # GATE_END and RANGE_END are 15 bits


def wide_out_of_window_count(rng, shots, span, delta):
    """N with N * Delta small, between 2^30 and S * U, at or just below S * U, between S * U
    and 2^31, past 2^31, or the largest count. A band with no count falls back to a small N."""
    exposure = shots * span
    bands = [
        (0, 20000),
        (-(-(1 << 30) // delta), (exposure - 1) // delta),
        (exposure // delta, exposure // delta),
        (exposure // delta + 1, ((1 << 31) - 1) // delta),
        (-(-(1 << 31) // delta), OOW_MAX),
        (OOW_MAX, OOW_MAX),
    ]
    low, high = bands[int(rng.integers(0, len(bands)))]
    high = min(high, OOW_MAX)
    if low > high:
        low, high = bands[0]
    return int(rng.integers(low, high + 1))


def build_wide_gate_frames(rng):
    frames = []

    # Fine frames whose S x U passes 2^30, and the gate [0, 16385) of 16,385 ticks
    # (shots, tau_f, zoom_shift, gate, channels)
    plans = [
        (COUNT_MAX, 127, 0, (0, GATE_END_MAX), list(range(0, 16))),
        (int(rng.integers(45000, COUNT_MAX + 1)), 127, 3,
         (int(rng.integers(0, 1000)), int(rng.integers(28000, GATE_END_MAX + 1))),
         list(range(16, 28))),
        (int(rng.integers(40000, COUNT_MAX + 1)), int(rng.integers(1, 128)), 2, (0, 30000),
         list(range(28, 40))),
        (int(rng.integers(45000, COUNT_MAX + 1)), int(rng.integers(1, 128)), 1,
         (int(rng.integers(0, 2000)), GATE_END_MAX), list(range(40, 52))),
        (50000, 127, 1, (0, (1 << 14) + 1), list(range(52, 64))),
    ]
    for shots, tau_f, zoom_shift, gate, channels in plans:
        frame = new_frame(len(frames) % 2, shots, True, int(rng.integers(0, 128)), zoom=True,
                          zoom_shift=zoom_shift, gate=gate, ambient=(0, 64), fine=True,
                          tau_f=tau_f)
        delta = tau_f << zoom_shift
        for position, channel in enumerate(channels):
            if position == len(channels) // 2:
                windows = [(0, 0), (0, 0)]  # coarse channel, so U is the whole gate
            else:
                windows = fine_windows(rng, delta)
            span = out_of_window_span(gate[0], gate[1], windows, zoom_shift)
            frame["windows"][channel] = windows
            frame["oow"][channel] = wide_out_of_window_count(rng, shots, span, delta)
            frame["prewin"][channel] = [pre_window_count(rng, shots) if valid else 0
                                        for valid, _ in windows]
            frame["channels"].append((channel, fine_histogram(rng, shots, tau_f, windows), -1))
        frames.append(frame)

    # Zoom frame without FINE_PILEUP, where U alone passes 2^14
    frame = new_frame(len(frames) % 2, 400, True, 8, zoom=True, zoom_shift=2,
                      gate=(0, GATE_END_MAX), ambient=(10, 50))
    for channel in range(0, 64, 5):
        if channel != 30:
            frame["windows"][channel] = fine_windows(rng, 8 << 2)
        frame["oow"][channel] = OOW_MAX if channel % 3 == 0 else int(rng.integers(0, 200000))
        frame["channels"].append((channel, rng.poisson(rng.uniform(1, 40), NUM_BINS), -1))
    frames.append(frame)

    # Coarse frame with the gate past 2^14
    frame = new_frame(len(frames) % 2, 400, True, 8, gate=(1000, GATE_END_MAX),
                      ambient=(0, NUM_BINS))
    for channel in range(3, 64, 12):
        rates = echo_rates(rng, RATED_EVENTS_PER_SHOT / NUM_BINS)
        frame["channels"].append((channel, dead_time_histogram(rng, rates, 400, 8, False), -1))
    frames.append(frame)
    return frames


class WideGateStats:
    """Corners of the frames with gates past 2^14 ticks."""

    def __init__(self):
        self.seen = set()

    def record(self, frame, channel, windowed, ambient):
        gate_length = frame["gate_end"] - frame["gate_start"]
        if not windowed:
            if gate_length > (1 << 14):
                self.seen.add(("coarse", "gate above 2^14"))
            return
        span = out_of_window_span(frame["gate_start"], frame["gate_end"],
                                  frame["windows"][channel], frame["zoom_shift"])
        if span <= (1 << 14):
            return
        if not frame["fine"]:
            self.seen.add(("plain", "span above 2^14"))
            return
        shots = channel_shots(frame, channel)
        count = frame["oow"][channel]
        exposure = shots * span
        dead = count * (frame["tau_f"] << frame["zoom_shift"])
        self.seen.add(("fine", "zoom_shift", frame["zoom_shift"]))
        if exposure < (1 << 30):
            return
        assert shots > (1 << 15)
        if dead >= exposure:
            self.seen.add(("fine", "difference clamped at 1"))
        if dead >= (1 << 31):
            self.seen.add(("fine", "N x Delta at or above 2^31"))
        if dead < exposure and ambient < AMBIENT_MAX:
            self.seen.add(("fine", "S x U at or above 2^30, level below the cap"))
            if dead >= (1 << 30):
                self.seen.add(("fine", "N x Delta at or above 2^30, difference positive"))
            wrapped = max(1, exposure % (1 << 30) - dead)
            level = min(AMBIENT_MAX, ((count * shots) << (16 + frame["zoom_shift"])) // wrapped)
            if level != ambient:
                self.seen.add(("fine", "S x U on 30 bits would change the level"))

    def check(self):
        wanted = {("coarse", "gate above 2^14"), ("plain", "span above 2^14"),
                  ("fine", "difference clamped at 1"), ("fine", "N x Delta at or above 2^31"),
                  ("fine", "S x U at or above 2^30, level below the cap"),
                  ("fine", "N x Delta at or above 2^30, difference positive"),
                  ("fine", "S x U on 30 bits would change the level")}
        wanted |= {("fine", "zoom_shift", z) for z in range(4)}
        missing = wanted - self.seen
        assert not missing, f"wide-gate corners not reached: {sorted(missing)}"
        print(f"model: {len(self.seen)} wide-gate corners reached")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--log2", action="store_true",
                        help="write only L(x), for every x below 2^16 and a sample above")
    parser.add_argument("--fine", action="store_true",
                        help="fine-window pile-up correction frames instead of the release set")
    parser.add_argument("--adapt", action="store_true",
                        help="frames whose channels run their own shifts")
    parser.add_argument("--mixed", action="store_true",
                        help="the fine-window frames with frames between them that FINE_PILEUP "
                        "does not act on")
    parser.add_argument("--wide-gate", action="store_true",
                        help="frames whose gates and out-of-window spans pass 2^14 ticks")
    parser.add_argument("--share", action="store_true",
                        help="fine-window frames at low shot counts with returns in the first "
                        "tau_f bins of each window")
    parser.add_argument("--ue", action="store_true",
                        help="flag an uncorrectable error on one beat of some channels")
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    if args.log2:
        inputs = log2_inputs(np.random.default_rng(args.seed))
        with open(os.path.join(args.outdir, "log2.txt"), "w", encoding="ascii") as handle:
            for x in inputs:
                handle.write(f"{x} {log2_fixed(x)}\n")
        assert log_entries_read == set(range(1 << 9))
        print(f"model: L(x) for {len(inputs)} inputs, every x from 1 to {COUNT_MAX} and every "
              f"exponent and 15-bit fraction above it")
        return
    rng = np.random.default_rng(args.seed)
    if args.fine:
        frames = build_fine_frames(rng)
    elif args.share:
        frames = build_share_frames(rng)
    elif args.mixed:
        frames = build_mixed_frames(rng)
    elif args.adapt:
        frames = build_adapt_frames(rng)
    elif args.wide_gate:
        frames = build_wide_gate_frames(rng)
    else:
        frames = build_frames(rng)
        # Pre-window counts are drawn apart, so the release frames stay as they were. With
        # FINE_PILEUP clear they must not change any result.
        noise = np.random.default_rng(args.seed + 1)
        for frame in frames:
            frame["prewin"] = [[int(v) for v in noise.integers(0, PREWIN_MAX + 1, 2)]
                               for _ in range(NUM_CHANNELS)]

    # UE beats are drawn apart, so the frames stay as they are without --ue
    ue_rng = np.random.default_rng(args.seed + 2)
    ue_beat_lines = []
    ue_info_lines = []
    ue_places = set()

    errors_by_key = {}
    share_errors = {"fraction": 0.0, "whole": 0.0}
    fine_stats = FineStats()
    adapt_stats = AdaptStats()
    wide_gate_stats = WideGateStats()
    config_lines = [f"{len(frames)}"]
    beat_lines = []
    value_lines = []
    info_lines = []
    spans = []
    ambients = []
    low_levels = []
    both_past_gate = False
    for frame in frames:
        frame["windowed"] = windowed_flags(frame)
        channels = frame["channels"]
        config_lines.append(" ".join(str(v) for v in (
            frame["buffer"], frame["shots"], frame["pileup"], frame["tau"],
            frame["ambient_start"], frame["ambient_length"], frame["gate_start"],
            frame["gate_end"], frame["zoom_shift"], frame["zoom"], len(channels), frame["fine"],
            frame["tau_f"], *frame["counts"])))
        for channel in range(NUM_CHANNELS):
            (v0, s0), (v1, s1) = frame["windows"][channel]
            p0, p1 = frame["prewin"][channel]
            config_lines.append(f"{v0} {s0} {v1} {s1} {frame['oow'][channel]} {p0} {p1} "
                                f"{frame['shifts'][channel]}")
        for position, (channel, hist, saturated_beat) in enumerate(channels):
            hist = [int(h) for h in hist]
            assert all(0 <= h <= COUNT_MAX for h in hist)
            windowed = frame["windowed"][channel]
            adapt_stats.record(frame, channel, windowed)
            corrected = frame["pileup"] and not windowed
            if windowed and frame["fine"]:
                values, clamped = correct_fine(frame, channel, hist)
                if args.share:
                    for key, error in share_accuracy(frame, channel, hist, values).items():
                        share_errors[key] = max(share_errors[key], error)
                elif not args.adapt:
                    fine_stats.record(frame, channel, hist, clamped)
            elif corrected:
                values, clamped, errors = correct(hist, channel_shots(frame, channel),
                                                  frame["tau"])
                key = frame.get("stats_key")
                if key:
                    errors_by_key.setdefault(key, []).extend(errors)
            else:
                values = [h << VALUE_FRAC_BITS for h in hist]
                clamped = False
            last_frame = position == len(channels) - 1
            ue_beat = -1
            if args.ue and ue_rng.random() < 0.3:
                ue_beat = int(ue_rng.choice([0, NUM_BINS // BINS_PER_GROUP - 1,
                                             int(ue_rng.integers(1, NUM_BINS // BINS_PER_GROUP - 1))]))
                ue_places.add("first" if ue_beat == 0 else
                              "last" if ue_beat == NUM_BINS // BINS_PER_GROUP - 1 else "middle")
                ue_beat_lines.append(str(len(beat_lines) + ue_beat))
                ue_info_lines.append(str(len(info_lines)))
            for group in range(NUM_BINS // BINS_PER_GROUP):
                bins = hist[group * 4:group * 4 + 4]
                last_channel = group == NUM_BINS // BINS_PER_GROUP - 1
                beat_lines.append(" ".join(str(v) for v in (
                    frame["buffer"], channel, group, *bins, int(group == saturated_beat),
                    int(last_channel), int(last_channel and last_frame))))
                value_lines.append(" ".join(str(v) for v in (
                    frame["buffer"], channel, group, *values[group * 4:group * 4 + 4],
                    int(windowed), int(last_channel), int(last_channel and last_frame))))
            ambient = ambient_level(frame, channel, values)
            ambients.append(ambient)
            wide_gate_stats.record(frame, channel, windowed, ambient)
            if windowed:
                span = out_of_window_span(frame["gate_start"], frame["gate_end"],
                                          frame["windows"][channel], frame["zoom_shift"])
                spans.append(span)
                if span >= MIN_OOW_SPAN and ambient < (1 << (AMBIENT_FRAC_BITS - 4)):
                    low_levels.append(ambient)
                ends = [start + (SEGMENT_BINS << frame["zoom_shift"])
                        for valid, start in frame["windows"][channel] if valid]
                if len(ends) == 2 and min(ends) > frame["gate_end"]:
                    both_past_gate = True
            info_lines.append(" ".join(str(v) for v in (
                frame["buffer"], channel, ambient, int(windowed), int(saturated_beat >= 0),
                int(clamped), int(last_frame))))

    if args.ue:
        assert ue_places == {"first", "middle", "last"}, f"UE beats only at {ue_places}"
        print(f"model: {len(ue_info_lines)} of {len(info_lines)} channels flagged by a UE beat")
    for name, lines in (("config.txt", config_lines), ("beats.txt", beat_lines),
                        ("values.txt", value_lines), ("infos.txt", info_lines),
                        ("ue_beats.txt", ue_beat_lines), ("ue_infos.txt", ue_info_lines)):
        with open(os.path.join(args.outdir, name), "w", encoding="ascii") as handle:
            handle.write("\n".join(lines) + "\n")

    # Accuracy of the fixed-point correction against float64 on unclamped bins
    for key, errors in errors_by_key.items():
        absolute = max(abs(e) for e, _ in errors)
        relative = max(abs(e) / exact for e, exact in errors if exact >= 16.0)
        print(f"model: {key}: {len(errors)} bins, max error {absolute:.4f} counts, "
              f"max relative error {relative:.2e} where the value is at least 16 counts")
    if args.share:
        # The share with its fraction must come closer to float64 than the whole-count share.
        print(f"model: bins below tau_f, largest error against float64 {share_errors['fraction']:.4f} "
              f"counts, {share_errors['whole']:.4f} counts with the share in whole counts")
        assert share_errors["fraction"] < share_errors["whole"]
    elif args.adapt:
        adapt_stats.check()
    elif args.wide_gate:
        wide_gate_stats.check()
    else:
        assert min(spans) < MIN_OOW_SPAN <= max(spans)
        assert AMBIENT_MAX in ambients, "no capped out-of-window level"
    if args.fine or args.mixed:
        fine_stats.check()
    elif args.share:
        pass
    elif not args.adapt and not args.wide_gate:
        assert log_entries_read == set(range(1 << 9)), "log2 table entries never read"
        assert both_past_gate, "no pair of windows that both end after the gate end"
    print(f"model: windowed levels below 1/16 count per bin {sorted(a for a in low_levels if a)}")
    print(f"model: out-of-window spans {sorted(spans)}")
    print(f"model: {len(frames)} frames, {len(beat_lines)} beats, {len(info_lines)} channels")


if __name__ == "__main__":
    main()
