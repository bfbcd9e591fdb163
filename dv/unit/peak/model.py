#!/usr/bin/env python3
"""Stimulus and expected echo items for the peak unit, written from the Processing section."""
import argparse
import math
import os

import numpy as np
from scipy import signal

NUM_BINS = 1024
SEGMENT_BINS = 512
NUM_ECHOES = 4
FILTERED_MIN = -(1 << 39)
FILTERED_MAX = (1 << 39) - 1
VALUE_MAX = (1 << 26) - 1
AMBIENT_MAX = (1 << 34) - 1
ONE = 1 << 8  # one count in corrected and filtered values
AMBIENT_ONE = 1 << 16  # one count per bin in the ambient level
ITEM_ECHO, ITEM_CHANNEL_END, ITEM_FRAME_END = 0, 1, 2


def saturate(value):
    return max(FILTERED_MIN, min(FILTERED_MAX, value))


def hex40(value):
    return f"{value & 0xFFFFFFFFFF:010x}"


def segments(windowed):
    if windowed:
        return [(0, SEGMENT_BINS), (SEGMENT_BINS, NUM_BINS)]
    return [(0, NUM_BINS)]


# REFERENCE RULES
def candidates_by_rule(y, windowed, radius):
    found = []
    for start, end in segments(windowed):
        for i in range(start + 1, end - 1):
            left = all(y[i] > y[j] for j in range(max(start, i - radius), i))
            right = all(y[i] >= y[j] for j in range(i + 1, min(end, i + radius + 1)))
            if left and right:
                found.append(i)
    return found


def candidates_by_numpy(y, windowed, radius):
    """Second computation of the same rule with sliding windows, used as a cross-check."""
    found = []
    for start, end in segments(windowed):
        seg = np.array(y[start:end], dtype=np.float64)
        pad = np.full(radius, -np.inf)
        padded = np.concatenate([pad, seg, pad])
        windows = np.lib.stride_tricks.sliding_window_view(padded, 2 * radius + 1)
        left = windows[:, :radius].max(axis=1)
        right = windows[:, radius + 1:].max(axis=1)
        mask = (seg > left) & (seg >= right)
        mask[0] = mask[-1] = False
        found.extend(int(i) + start for i in np.nonzero(mask)[0])
    return found


def cross_check(y, windowed, radius, stats):
    rule = candidates_by_rule(y, windowed, radius)
    if candidates_by_numpy(y, windowed, radius) != rule:
        raise SystemExit("model: numpy and loop candidate searches disagree")
    # find_peaks treats a plateau as one peak at its middle, and ignores the radius. On
    # plateau-free data with radius 1 both rules give the same bins.
    if radius == 1:
        for start, end in segments(windowed):
            seg = np.array(y[start:end], dtype=np.int64)
            if np.any(seg[1:] == seg[:-1]):
                stats["plateau_segments"] += 1
                continue
            peaks, _ = signal.find_peaks(seg)
            mine = [i - start for i in rule if start <= i < end]
            if list(peaks) != mine:
                raise SystemExit("model: find_peaks disagrees on plateau-free data")
            stats["find_peaks_segments"] += 1
    return rule


def channel_items(frame, channel, stats):
    taps = frame["taps"][: frame["length"]]
    sum_k = sum(taps)
    sum_k2 = sum(t * t for t in taps)
    a = channel["ambient"]
    background = a * sum_k
    variance = channel["ambient_var"] * sum_k2
    sigma = math.isqrt(variance << 16)
    limit = background + ((frame["k"] * sigma) >> 4)
    background_out = saturate(background >> 8)

    y = channel["y"]
    found = cross_check(y, channel["windowed"], frame["radius"], stats)
    ranked = sorted(found, key=lambda i: (-y[i], i))[:NUM_ECHOES]
    echoes = [i for i in ranked if (y[i] << 8) > limit]
    plain_sigma = math.isqrt((a * sum_k2) << 16)
    plain_limit = background + ((frame["k"] * plain_sigma) >> 4)
    if plain_sigma != sigma:
        stats["variance_sigma"] += 1
    if [i for i in ranked if (y[i] << 8) > plain_limit] != echoes:
        stats["variance_echoes"] += 1
    if channel["ue"]:
        stats["ue_channels"] += 1
        stats["ue_withheld"] += len(echoes)
        echoes = []
    stats["candidates"] += len(found)
    stats["echoes"] += len(echoes)
    stats["max_candidates"] = max(stats["max_candidates"], len(found))

    items = []
    for index, i in enumerate(echoes):
        start, end = [(s, e) for s, e in segments(channel["windowed"]) if s <= i < e][0]
        hood = [y[j] if start <= j < end else background_out for j in range(i - 2, i + 3)]
        items.append((ITEM_ECHO, index, i, hood, len(echoes)))
    items.append((ITEM_CHANNEL_END, 0, 0, [0] * 5, len(echoes)))
    lines = []
    for kind, index, i, hood, count in items:
        if kind == ITEM_ECHO:
            fields = [kind, frame["buffer"], f"{channel['channel']:x}", index, i]
            fields += [hex40(v) for v in hood]
        else:
            fields = [kind, frame["buffer"], f"{channel['channel']:x}", 0, 0] + ["0"] * 5
        fields += [hex40(background_out), f"{sigma:x}", int(channel["windowed"]),
                   int(channel["saturated"]), int(channel["pileup"]), count, int(channel["ue"])]
        lines.append(" ".join(str(f) if isinstance(f, int) else f for f in fields))
    return lines


# CHANNEL SHAPES
def filtered_from_counts(counts, taps, windowed):
    y = []
    for start, end in segments(windowed):
        seg = signal.lfilter(np.array(taps, dtype=np.float64), [1.0],
                             np.array(counts[start:end], dtype=np.float64))
        exact = np.convolve(np.array(counts[start:end], dtype=np.int64),
                            np.array(taps, dtype=np.int64))[: end - start]
        if np.max(np.abs(seg - exact)) > 0.5 and np.max(np.abs(exact)) < 2 ** 52:
            raise SystemExit("model: lfilter and exact convolution disagree")
        y.extend(saturate(int(v)) for v in exact)
    return y


def shape_realistic(rng, frame, windowed):
    rate = rng.uniform(0.2, 30.0)
    counts = (rng.poisson(rate, NUM_BINS) << 8).astype(np.int64)
    for _ in range(rng.integers(0, 7)):
        centre = rng.uniform(0, NUM_BINS)
        width = rng.uniform(0.6, 3.0)
        height = rng.uniform(5, 4000)
        bins = np.arange(NUM_BINS)
        counts += (ONE * height * np.exp(-0.5 * ((bins - centre) / width) ** 2)).astype(np.int64)
    counts = np.minimum(counts, VALUE_MAX)
    taps = frame["taps"][: frame["length"]]
    ambient = int(max(0, min(AMBIENT_MAX, round(rate * AMBIENT_ONE + rng.normal(0, 4 * 4096)))))
    return filtered_from_counts(counts, taps, windowed), ambient


def shape_two_close(rng, frame, windowed):
    y = [int(v) for v in rng.integers(0, 50, NUM_BINS)]
    for base in range(20, NUM_BINS - 20, 97):
        level = int(rng.integers(1000, 100000))
        y[base] = level
        y[base + 1] = level // 2
        y[base + 2] = level - int(rng.integers(1, 100))
        y[base - 1] = 0
        y[base + 3] = 0
    return y, int(rng.integers(0, 30 << 8))


def shape_plateau(rng, frame, windowed):
    y = [0] * NUM_BINS
    position = 0
    while position < NUM_BINS:
        length = int(rng.integers(1, 7))
        level = int(rng.integers(0, 8)) * 1000
        for i in range(position, min(NUM_BINS, position + length)):
            y[i] = level
        position += length
    return y, int(rng.integers(0, 30 << 8))


def shape_edges(rng, frame, windowed):
    y = [int(v) for v in rng.integers(0, 100, NUM_BINS)]
    for i, level in ((0, 9000), (1, 8000), (510, 7000), (511, 9500), (512, 9900), (513, 6000),
                     (1022, 8500), (1023, 9999), (2, 10), (509, 10), (514, 10), (1021, 10)):
        y[i] = level
    return y, int(rng.integers(0, 30 << 8))


def shape_edges_inner(rng, frame, windowed):
    """Candidates next to the segment ends, whose neighbourhoods reach outside the segment."""
    y = [int(v) for v in rng.integers(0, 20, NUM_BINS)]
    for i, level in ((0, 5000), (1, 8000), (2, 30), (509, 40), (510, 7000), (511, 6000),
                     (512, 5000), (513, 9000), (514, 50), (1021, 60), (1022, 8500),
                     (1023, 8400)):
        y[i] = level
    return y, int(rng.integers(0, 10 << 8))


def shape_at_threshold(rng, frame, windowed):
    """Peaks just below, at and just above T for unit taps and k = 0, where T = a.

    The ambient level is placed on a multiple of 256, one below it, or between two, so that
    (y << 8) > T is tried on both sides of each rounding of T."""
    level = int(rng.integers(1000, 1 << 25))
    y = [0] * NUM_BINS
    for position, value in ((100, level - 1), (300, level), (500, level + 1), (700, level + 2)):
        y[position] = value
    return y, (level << 8) + int(rng.choice([0, -1, 1, int(rng.integers(2, 256))]))


def shape_pair_ties(rng, frame, windowed):
    """Equal peaks two bins apart inside one group of four, so both arrive in one cycle."""
    y = [0] * NUM_BINS
    for group in rng.choice(np.arange(1, 255), 6, replace=False):
        level = int(rng.choice([4444, 5555]))
        first = 4 * int(group) + int(rng.integers(0, 2))
        y[first] = level
        y[first + 2] = level
    return y, 0


def shape_flat(rng, frame, windowed):
    level = int(rng.integers(5000, 50000))
    return [level] * NUM_BINS, 1 << 8


def shape_noisy_above(rng, frame, windowed):
    level = int(rng.integers(5000, 50000))
    y = [level + int(v) for v in rng.integers(-300, 300, NUM_BINS)]
    return y, 1 << 8


def shape_ties(rng, frame, windowed):
    y = [0] * NUM_BINS
    for i in sorted(rng.choice(np.arange(4, NUM_BINS - 4, 5), 12, replace=False)):
        y[int(i)] = 7777
    y[int(rng.integers(3, 100)) * 5 + 1] = 7777 + 1
    return y, 0


def shape_extremes(rng, frame, windowed):
    y = [int(v) for v in rng.integers(FILTERED_MIN, FILTERED_MAX, NUM_BINS, dtype=np.int64)]
    for i in rng.choice(NUM_BINS, 6, replace=False):
        y[int(i)] = int(rng.choice([FILTERED_MIN, FILTERED_MAX]))
    return y, int(rng.choice([0, 1, AMBIENT_MAX, int(rng.integers(0, AMBIENT_MAX))]))


def shape_negative(rng, frame, windowed):
    y = [int(v) for v in rng.integers(-200000, -1000, NUM_BINS)]
    return y, int(rng.integers(0, 5000 << 8))


SHAPES = {
    "realistic": shape_realistic,
    "two_close": shape_two_close,
    "plateau": shape_plateau,
    "edges": shape_edges,
    "flat": shape_flat,
    "noisy_above": shape_noisy_above,
    "ties": shape_ties,
    "edges_inner": shape_edges_inner,
    "at_threshold": shape_at_threshold,
    "pair_ties": shape_pair_ties,
    "extremes": shape_extremes,
    "negative": shape_negative,
}


def make_frame(rng, index, plan):
    radius = plan.get("radius", int(rng.integers(1, 5)))
    length = plan.get("length", int(rng.integers(1, 17)))
    taps = [int(t) for t in rng.integers(-128, 128, 16)]
    if plan.get("positive_taps", rng.random() < 0.7):
        taps[:length] = [int(t) for t in rng.integers(0, 128, length)]
    if "taps" in plan:
        taps[: len(plan["taps"])] = plan["taps"]
        length = len(plan["taps"])
    frame = {
        "index": index,
        "buffer": index % 2,
        "radius": radius,
        "k": plan.get("k", int(rng.integers(0, 256))),
        "length": length,
        "taps": taps,
        "channels": [],
    }
    for number in range(plan.get("channels", 6)):
        shape = plan["shapes"][number % len(plan["shapes"])]
        windowed = bool(rng.random() < 0.4) if "windowed" not in plan else plan["windowed"]
        y, ambient = SHAPES[shape](rng, frame, windowed)
        assert 0 <= ambient <= AMBIENT_MAX and all(FILTERED_MIN <= v <= FILTERED_MAX for v in y)
        frame["channels"].append({
            "channel": (plan.get("first_channel", 0) + number) % 64,
            "windowed": windowed,
            "ambient": ambient,
            "saturated": bool(rng.random() < 0.2),
            "pileup": bool(rng.random() < 0.2),
            "shape": shape,
            "y": y,
        })
    if plan.get("variance"):
        for channel in frame["channels"]:
            channel["ambient_var"] = variance_level(rng, channel["ambient"])
    else:
        for channel in frame["channels"]:
            channel["ambient_var"] = channel["ambient"]
    return frame


def variance_level(rng, ambient):
    """A variance level a_v as the spatial filter could give it, mostly below a."""
    choice = int(rng.integers(0, 6))
    if choice == 0:
        return ambient
    if choice == 1:
        return 0
    if choice == 2:
        return AMBIENT_MAX
    if choice == 3:
        return min(AMBIENT_MAX, ambient + 1)
    if choice == 4:
        return int(rng.integers(0, AMBIENT_MAX + 1))
    return (ambient * int(rng.integers(1, 257))) >> 8


PLANS = [
    {"radius": 1, "shapes": ["two_close"], "channels": 2, "k": 0},
    {"radius": 2, "shapes": ["two_close"], "channels": 2, "k": 0},
    {"shapes": ["plateau", "edges"], "channels": 4, "k": 0, "taps": [1]},
    {"shapes": ["edges"], "channels": 2, "windowed": True, "k": 0, "taps": [1]},
    {"shapes": ["flat", "noisy_above"], "channels": 4, "k": 16, "taps": [1]},
    {"shapes": ["ties"], "channels": 3, "k": 0, "taps": [1]},
    {"radius": 1, "shapes": ["pair_ties"], "channels": 3, "k": 0, "taps": [1]},
    {"shapes": ["edges_inner"], "channels": 4, "k": 0, "taps": [1]},
    {"shapes": ["at_threshold"], "channels": 3, "k": 0, "taps": [1]},
    {"shapes": ["extremes", "negative"], "channels": 6},
    {"shapes": ["extremes"], "channels": 2, "taps": [-128] * 16, "k": 255},
    {"shapes": ["realistic"], "channels": 8},
    {"radius": 1, "shapes": ["extremes", "negative", "realistic"], "channels": 6},
    {"shapes": ["realistic", "noisy_above", "plateau"], "channels": 6, "first_channel": 60},
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=14)
    parser.add_argument("--out", required=True)
    parser.add_argument("--variance", action="store_true",
                        help="draw a variance level a_v apart from a for every channel")
    parser.add_argument("--ue", action="store_true",
                        help="flag some channels by an uncorrectable error, the last channel of "
                        "every third frame among them")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    plans = PLANS + [{"shapes": list(SHAPES), "channels": 9}] * max(0, args.frames - len(PLANS))
    if args.variance:
        plans = [dict(plan, variance=True) for plan in plans]
    frames = [make_frame(rng, index, plan) for index, plan in enumerate(plans)]
    # UE flags come from their own generator, so the frames stay as they are without --ue
    ue_rng = np.random.default_rng(args.seed + 1)
    for frame in frames:
        for number, channel in enumerate(frame["channels"]):
            last = number == len(frame["channels"]) - 1
            channel["ue"] = args.ue and (ue_rng.random() < 0.3 or (last and frame["index"] % 3 == 0))
    stats = {"candidates": 0, "echoes": 0, "max_candidates": 0, "find_peaks_segments": 0,
             "plateau_segments": 0, "variance_sigma": 0, "variance_echoes": 0, "ue_channels": 0,
             "ue_withheld": 0}

    beats, infos, expected, configs = [], [], [], []
    for frame in frames:
        configs.append(" ".join(str(v) for v in [frame["index"], frame["buffer"], frame["radius"],
                                                  frame["k"], frame["length"]]
                                + [f"{t & 0xFF:02x}" for t in frame["taps"]]))
        first_channel_beat = []
        for number, channel in enumerate(frame["channels"]):
            first_channel_beat.append(len(beats))
            last_frame = int(number == len(frame["channels"]) - 1)
            for group in range(NUM_BINS // 4):
                values = channel["y"][4 * group:4 * group + 4]
                beats.append(" ".join([str(frame["index"]), str(frame["buffer"]),
                                       f"{channel['channel']:x}", f"{group:x}",
                                       str(int(channel["windowed"])), str(int(group == 255)),
                                       str(int(group == 255 and last_frame))]
                                      + [hex40(v) for v in values]))
            expected.extend(channel_items(frame, channel, stats))
        for number, channel in enumerate(frame["channels"]):
            # Infos may come before or after the channel's own last beat, but never later than
            # the next channel's last beat, because the search holds two channels at most.
            last_safe = first_channel_beat[number] + 2 * 256 - 1
            release = min(first_channel_beat[number] + int(rng.integers(0, 512)), last_safe,
                          len(beats) - 1)
            last_frame = int(number == len(frame["channels"]) - 1)
            infos.append(" ".join(str(v) for v in [
                frame["index"], frame["buffer"], f"{channel['channel']:x}",
                f"{channel['ambient']:x}", f"{channel['ambient_var']:x}", int(channel["windowed"]),
                int(channel["saturated"]),
                int(channel["pileup"]), last_frame, release, int(channel["ue"])]))
        expected.append(" ".join(str(v) for v in [ITEM_FRAME_END, frame["buffer"],
                                                  f"{frame['channels'][-1]['channel']:x}", 0, 0]
                                 + ["0"] * 5 + [hex40(saturate(0)), "0", 0, 0, 0, 0, 0]))

    for name, lines in (("config.txt", configs), ("beats.txt", beats), ("infos.txt", infos),
                        ("expected.txt", expected)):
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    if args.ue:
        assert stats["ue_channels"] and stats["ue_withheld"], "no flagged channel with echoes"
        print(f"model: {stats['ue_channels']} channels flagged by a UE, "
              f"{stats['ue_withheld']} echoes withheld")
    with open(os.path.join(args.out, "counts.txt"), "w") as handle:
        handle.write(f"{len(configs)} {len(beats)} {len(infos)} {len(expected)}\n")
    print(f"model: {len(frames)} frames, {len(infos)} channels, {stats['candidates']} candidates, "
          f"{stats['echoes']} echoes, at most {stats['max_candidates']} candidates in a channel, "
          f"find_peaks agreed on {stats['find_peaks_segments']} plateau-free segments "
          f"({stats['plateau_segments']} segments with plateaus left to the rule), "
          f"{stats['variance_sigma']} channels whose variance level moves sigma and "
          f"{stats['variance_echoes']} whose echoes it changes")


if __name__ == "__main__":
    main()
