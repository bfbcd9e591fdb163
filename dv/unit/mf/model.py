#!/usr/bin/env python3
import argparse
import os

import numpy as np
from scipy.signal import lfilter

NUM_BINS = 1024
BINS_PER_GROUP = 4
SEGMENT_BINS = 512
MAX_TAPS = 16
VALUE_MAX = (1 << 26) - 1
AMBIENT_MAX = (1 << 34) - 1
FILTERED_MAX = (1 << 39) - 1
FILTERED_MIN = -(1 << 39)
FRAC_BITS = 8


def filter_segment(taps, values):
    """y[i] = sum of k[j] * c[i - j] over the segment, with zero history."""
    out = np.zeros(len(values), dtype=np.int64)
    for j, tap in enumerate(taps):
        out[j:] += int(tap) * values[:len(values) - j]
    reference = lfilter(np.asarray(taps, dtype=np.float64), [1.0],
                        values.astype(np.float64))
    # Sums stay below 2^53, so float64 is exact here.
    assert np.array_equal(out, reference.astype(np.int64)), "lfilter disagrees"
    return out


def filter_channel(taps, values, windowed):
    if windowed:
        return np.concatenate((filter_segment(taps, values[:SEGMENT_BINS]),
                               filter_segment(taps, values[SEGMENT_BINS:])))
    return filter_segment(taps, values)


def random_values(rng, kind):
    if kind == "max":
        return np.full(NUM_BINS, VALUE_MAX, dtype=np.int64)
    if kind == "large":
        values = rng.integers(VALUE_MAX // 2, VALUE_MAX + 1, NUM_BINS)
        values[rng.integers(0, NUM_BINS, 40)] = 0
        return values
    if kind == "edges":
        # Steps at the segment edge and the channel's ends show any leaked history.
        values = rng.integers(0, 200, NUM_BINS) << FRAC_BITS
        values[SEGMENT_BINS - 16:SEGMENT_BINS] = VALUE_MAX
        values[NUM_BINS - 16:] = VALUE_MAX
        return values
    values = rng.poisson(30, NUM_BINS) << FRAC_BITS
    for _ in range(rng.integers(1, 4)):
        centre = rng.integers(0, NUM_BINS)
        values[max(0, centre - 3):centre + 3] += rng.integers(0, 1 << 24)
    return np.minimum(values, VALUE_MAX)


def build_frames(rng):
    frames = []

    def frame(buffer, length, taps, channels):
        full = list(taps) + [int(t) for t in rng.integers(-128, 128, MAX_TAPS - len(taps))]
        frames.append({"buffer": buffer, "length": length, "centre": int(rng.integers(0, length)),
                       "taps": full, "channels": channels})

    def channels(count, kinds, windowed_share):
        out = []
        for index in range(count):
            channel = int(rng.integers(0, 64))
            windowed = bool(rng.random() < windowed_share)
            out.append((channel, windowed, random_values(rng, kinds[index % len(kinds)])))
        return out

    frame(0, 1, [5], channels(3, ["normal", "edges"], 0.5))
    frame(1, 3, [-3, 7, -2], channels(4, ["normal", "edges", "large"], 0.5))
    frame(0, 16, [int(t) for t in rng.integers(-128, 128, 16)],
          channels(5, ["large", "normal", "edges"], 0.4))
    frame(1, 16, [127] * 16, channels(2, ["max", "large"], 0.5))
    frame(0, 16, [-128] * 16, channels(2, ["max", "edges"], 0.5))
    frame(1, 5, [int(t) for t in rng.integers(-128, 128, 5)], channels(4, ["normal", "edges"], 1.0))
    frame(0, 2, [-128, 127], channels(3, ["large", "edges"], 0.0))
    frame(1, 15, [int(t) for t in rng.integers(-128, 128, 15)], channels(3, ["normal", "large"], 0.5))
    frame(0, 16, [int(t) for t in rng.integers(-20, 40, 16)], channels(64, ["normal"], 0.3))
    return frames


def info_line(info):
    return " ".join(str(info[key]) for key in ("buffer", "channel", "ambient", "windowed", "saturated",
                                                "clamped", "last_in_frame"))


def forwarded_infos(frames, infos):
    """Infos the unit must emit: one per filtered channel, in channel order, with the channel's own
    buffer, number and segmenting and the frame's end on its last channel."""
    out = []
    drawn = iter(infos)
    for frame in frames:
        for position, (channel, windowed, _) in enumerate(frame["channels"]):
            info = next(drawn)
            out.append({"buffer": frame["buffer"], "channel": channel, "ambient": info["ambient"],
                        "ambient_var": info["ambient_var"],
                        "windowed": int(windowed), "saturated": info["saturated"], "clamped": info["clamped"],
                        "last_in_frame": int(position == len(frame["channels"]) - 1)})
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=20261221)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    frames = build_frames(rng)
    os.makedirs(args.outdir, exist_ok=True)

    config_lines = [f"{len(frames)}"]
    value_lines = []
    filtered_lines = []
    infos = []
    extremes = [0, 0]
    for frame in frames:
        buffer = frame["buffer"]
        taps = frame["taps"][:frame["length"]]
        config_lines.append(" ".join(str(v) for v in (
            buffer, frame["length"], frame["centre"], len(frame["channels"]), *frame["taps"])))
        for position, (channel, windowed, values) in enumerate(frame["channels"]):
            assert values.min() >= 0 and values.max() <= VALUE_MAX
            raw = filter_channel(taps, values, windowed)
            extremes[0] = max(extremes[0], int(raw.max()))
            extremes[1] = min(extremes[1], int(raw.min()))
            filtered = np.clip(raw, FILTERED_MIN, FILTERED_MAX)
            last_frame = position == len(frame["channels"]) - 1
            for group in range(NUM_BINS // BINS_PER_GROUP):
                last_channel = group == NUM_BINS // BINS_PER_GROUP - 1
                bins = slice(group * 4, group * 4 + 4)
                tail = (int(windowed), int(last_channel), int(last_channel and last_frame))
                value_lines.append(" ".join(str(int(v)) for v in (
                    buffer, channel, group, *values[bins], *tail)))
                filtered_lines.append(" ".join(str(int(v)) for v in (
                    buffer, channel, group, *filtered[bins], *tail)))
            infos.append({"buffer": buffer, "channel": channel, "ambient": int(rng.integers(0, AMBIENT_MAX + 1)),
                          "windowed": int(windowed), "saturated": int(rng.integers(0, 2)),
                          "clamped": int(rng.integers(0, 2)), "last_in_frame": int(last_frame)})

    # The variance level is drawn apart from the ambient level, from its own generator so that
    # the other vectors of a seed stay as they were.
    variance_rng = np.random.default_rng(args.seed + 1)
    for info in infos:
        info["ambient_var"] = int(variance_rng.integers(0, AMBIENT_MAX + 1))

    info_lines = [info_line(info) for info in infos]
    forwarded = forwarded_infos(frames, infos)
    expected_lines = [info_line(info) for info in forwarded]
    variance_lines = [str(info["ambient_var"]) for info in infos]
    variance_expected_lines = [str(info["ambient_var"]) for info in forwarded]
    for name, lines in (("config.txt", config_lines), ("values.txt", value_lines),
                        ("filtered.txt", filtered_lines), ("infos.txt", info_lines),
                        ("infos_expected.txt", expected_lines), ("variances.txt", variance_lines),
                        ("variances_expected.txt", variance_expected_lines)):
        with open(os.path.join(args.outdir, name), "w", encoding="ascii") as handle:
            handle.write("\n".join(lines) + "\n")
    # The 40-bit range holds every sum of sixteen taps, so the full-scale frames must reach
    # both ends of the sum exactly and never the clamp.
    assert extremes == [16 * 127 * VALUE_MAX, -16 * 128 * VALUE_MAX], extremes
    assert FILTERED_MIN < extremes[1] and extremes[0] < FILTERED_MAX
    print(f"model: {len(frames)} frames, {len(value_lines)} beats, {len(infos)} channels, "
          f"filtered range {extremes[1]} to {extremes[0]}, lfilter agrees")


if __name__ == "__main__":
    main()
