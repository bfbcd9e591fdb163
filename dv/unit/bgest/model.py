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
RATED_EVENTS_PER_SHOT = 16
LOW_AMBIENT = 0.07  # counts per bin per frame


# FIXED-POINT LOG2 AND CORRECTION

LOG_TABLE = [math.floor((1 << 20) * math.log2(1 + k / 512) + 0.5) for k in range(513)]
log_entries_read = set()


def log2_fixed(x):
    assert 1 <= x <= COUNT_MAX
    e = x.bit_length() - 1
    f = (x << (15 - e)) & 0x7FFF
    k = f >> 6
    r = f & 0x3F
    log_entries_read.add(k)
    return (e << 20) + LOG_TABLE[k] + (((LOG_TABLE[k + 1] - LOG_TABLE[k]) * r) >> 6)


def correct(hist, shots, tau):
    """Returns corrected values, the clamp flag and the float64 errors of unclamped bins."""
    values = []
    clamped = False
    errors = []
    prefix = np.concatenate(([0], np.cumsum(hist, dtype=np.int64)))
    for i, h in enumerate(hist):
        low = 0 if tau == 0 else max(0, i - tau)
        window = int(prefix[i] - prefix[low])
        live = max(shots - window, 1)
        escape = live - int(h)
        bin_clamped = escape < 1
        if bin_clamped:
            escape = 1
            clamped = True
        c = (shots * (log2_fixed(live) - log2_fixed(escape)) * LN2_Q16 + (1 << 27)) >> 28
        c = min(VALUE_MAX, c)
        values.append(c)
        if not bin_clamped and c < VALUE_MAX:
            exact = shots * (math.log(live) - math.log(escape))
            errors.append((c / (1 << VALUE_FRAC_BITS) - exact, exact))
    return values, clamped, errors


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
              ambient=(0, NUM_BINS)):
    return {
        "buffer": buffer,
        "shots": shots,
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


def windowed_flags(frame):
    return [bool(frame["zoom"]) and any(valid for valid, _ in frame["windows"][channel])
            for channel in range(NUM_CHANNELS)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--log2", action="store_true", help="write only L(x) for every x")
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    if args.log2:
        with open(os.path.join(args.outdir, "log2.txt"), "w", encoding="ascii") as handle:
            for x in range(1, COUNT_MAX + 1):
                handle.write(f"{x} {log2_fixed(x)}\n")
        assert log_entries_read == set(range(1 << 9))
        print(f"model: L(x) for x from 1 to {COUNT_MAX}")
        return
    rng = np.random.default_rng(args.seed)
    frames = build_frames(rng)

    errors_by_key = {}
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
            frame["gate_end"], frame["zoom_shift"], frame["zoom"], len(channels))))
        for channel in range(NUM_CHANNELS):
            (v0, s0), (v1, s1) = frame["windows"][channel]
            config_lines.append(f"{v0} {s0} {v1} {s1} {frame['oow'][channel]}")
        for position, (channel, hist, saturated_beat) in enumerate(channels):
            hist = [int(h) for h in hist]
            assert all(0 <= h <= COUNT_MAX for h in hist)
            windowed = frame["windowed"][channel]
            corrected = frame["pileup"] and not windowed
            if corrected:
                values, clamped, errors = correct(hist, frame["shots"], frame["tau"])
                key = frame.get("stats_key")
                if key:
                    errors_by_key.setdefault(key, []).extend(errors)
            else:
                values = [h << VALUE_FRAC_BITS for h in hist]
                clamped = False
            last_frame = position == len(channels) - 1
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

    for name, lines in (("config.txt", config_lines), ("beats.txt", beat_lines),
                        ("values.txt", value_lines), ("infos.txt", info_lines)):
        with open(os.path.join(args.outdir, name), "w", encoding="ascii") as handle:
            handle.write("\n".join(lines) + "\n")

    # Accuracy of the fixed-point correction against float64 on unclamped bins
    for key, errors in errors_by_key.items():
        absolute = max(abs(e) for e, _ in errors)
        relative = max(abs(e) / exact for e, exact in errors if exact >= 16.0)
        print(f"model: {key}: {len(errors)} bins, max error {absolute:.4f} counts, "
              f"max relative error {relative:.2e} where the value is at least 16 counts")
    assert min(spans) < MIN_OOW_SPAN <= max(spans)
    assert log_entries_read == set(range(1 << 9)), "log2 table entries never read"
    assert AMBIENT_MAX in ambients, "no capped out-of-window level"
    assert both_past_gate, "no pair of windows that both end after the gate end"
    print(f"model: windowed levels below 1/16 count per bin {sorted(a for a in low_levels if a)}")
    print(f"model: out-of-window spans {sorted(spans)}")
    print(f"model: {len(frames)} frames, {len(beat_lines)} beats, {len(info_lines)} channels")


if __name__ == "__main__":
    main()
