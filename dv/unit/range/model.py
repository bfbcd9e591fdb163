#!/usr/bin/env python3
"""Stimulus and expected point items for the range unit, from the exact rational formulas."""
import argparse
import os
from fractions import Fraction

import numpy as np

NUM_CHANNELS = 64
SEGMENT_BINS = 512
FILTERED_MIN = -(1 << 39)
FILTERED_MAX = (1 << 39) - 1
SIGMA_MAX = (1 << 35) - 1
DISTANCE_MAX = (1 << 20) - 1
DROP_BITS = 15  # reduced drops of the shared weights
WEIGHT_BITS = 16  # reduced weights, set by the peak weight
CENTROID_DELTA_MAX = 64
POSITION_MAX = (1 << 14) - 1
INTENSITY_MAX = 65535
COUNT_MAX = 65535
NUM_SHIFTS = 8
ITEM_ECHO, ITEM_CHANNEL_END, ITEM_FRAME_END = 0, 1, 2


def hex40(value):
    return f"{value & 0xFFFFFFFFFF:010x}"


def round_half_away(value):
    magnitude = (abs(value.numerator) * 2 + value.denominator) // (2 * value.denominator)
    return -magnitude if value < 0 else magnitude


# EXPECTED VALUES
def offset_ticks(offset):
    """Whole-tick part o_t of a zero offset, rounded half up."""
    return (offset + 32) >> 6


def aligned(frame, item):
    """The ingress aligns every coarse-binned channel of a SPATIAL frame."""
    return frame.get("spatial", False) and not item["windowed"]


def reduction(value, bits):
    """Right shift that brings a non-negative value below 2^bits."""
    return max(0, value.bit_length() - bits)


def shared_weights(hood, background):
    """U[-2..2] of a centroid echo: outer weights capped at the peak weight and shared by the
    drops, on drops reduced to 15 bits and weights reduced to 16 bits."""
    weights = [max(v - background, 0) for v in hood]
    weights[0] = min(weights[0], weights[2])
    weights[4] = min(weights[4], weights[2])
    rise, fall = hood[2] - hood[1], hood[2] - hood[3]
    drop_shift = reduction(rise | fall, DROP_BITS)
    rise, fall = rise >> drop_shift, fall >> drop_shift
    weight_shift = reduction(weights[2], WEIGHT_BITS)
    reduced = [w >> weight_shift for w in weights]
    total = rise + fall
    return [fall * reduced[0], total * reduced[1], total * reduced[2], total * reduced[3],
            rise * reduced[4]]


def point(frame, item):
    hood, background, sigma = item["hood"], item["background"], item["sigma"]
    peak = hood[2]
    if frame["interp"] == 0:
        delta = round_half_away(Fraction(32 * (hood[3] - hood[1]),
                                         2 * peak - hood[1] - hood[3]))
    else:
        weights = shared_weights(hood, background)
        delta = round_half_away(Fraction(64 * sum(j * w for j, w in zip(range(-2, 3), weights)),
                                         sum(weights)))
        if abs(delta) > CENTROID_DELTA_MAX:
            raise SystemExit(f"model: centroid delta {delta} beyond {CENTROID_DELTA_MAX}")
    p = item["bin"] - frame["centre"]
    offset = frame["offsets"][item["channel"]]
    if item["windowed"]:
        window = item["bin"] // SEGMENT_BINS
        start = frame["starts"][item["channel"]][window]
        raw = start * 64 + ((((p - SEGMENT_BINS * window) * 64) + delta + 32)
                            << frame["zoom_shift"])
    else:
        window = 0
        raw = ((p * 64) + delta + 32) << frame["bin_shift"]
    if aligned(frame, item):
        # The bins already carry o_t, and the track stays in raw ticks.
        distance = raw + offset - (offset_ticks(offset) << 6)
        position = max(0, min(POSITION_MAX, raw // 64 - offset_ticks(offset)))
    else:
        distance = raw + offset
        position = max(0, min(POSITION_MAX, raw // 64))
    clamped = max(0, min(DISTANCE_MAX, distance))
    above = peak - background
    intensity = min(INTENSITY_MAX, max(0, above) >> 8)
    confidence = 255 if sigma == 0 else min(255, (max(0, above) << 11) // sigma)
    return delta, distance, clamped, intensity, confidence, window, position


def assign_shots(rng, frame, plan):
    if "intensities" in plan:
        frame["counts"] = list(plan["counts"])
        frame["shifts"] = [channel % NUM_SHIFTS for channel in range(NUM_CHANNELS)]
    else:
        frame["counts"] = draw_counts(rng)
        frame["shifts"] = draw_shifts(rng, frame["index"])
    if plan.get("half_shifted"):
        # Even channels unshifted, odd ones on shifts 1 to 7
        frame["shifts"] = [0 if channel % 2 == 0 else 1 + (channel // 2) % (NUM_SHIFTS - 1)
                           for channel in range(NUM_CHANNELS)]


def scaled_intensity(intensity, shift, counts):
    """Intensity for the frame's full shot count, from I and the channel's shift."""
    if shift == 0:
        return intensity
    if counts[shift] == 0:
        return 0
    return min(INTENSITY_MAX, intensity * counts[0] // counts[shift])


def ratio_method_holds(rng, count):
    """The unit scales by floor(I * ceil((a << 32) / b) / 2^32). Checks it against the exact
    floor on the edges of I, a and b and on random triples, with the unit's 16-bit partial sums."""
    edges = [1, 2, 3, 7, 255, 256, 257, 32767, 32768, 65533, 65534, 65535]
    triples = [(i, a, b) for i in [0] + edges for a in edges for b in edges]
    triples += [tuple(int(v) for v in row)
                for row in rng.integers(1, COUNT_MAX + 1, (count, 3), dtype=np.int64)]
    for intensity, a, b in triples:
        quotient, remainder = divmod(a << 32, b)
        parts = [(quotient >> (16 * k)) & 0xFFFF for k in range(3)]
        low = intensity * parts[0] + (intensity if remainder else 0)
        middle = (low >> 16) + intensity * parts[1]
        high = (middle >> 16) + intensity * parts[2]
        if min(INTENSITY_MAX, high) != min(INTENSITY_MAX, intensity * a // b):
            raise SystemExit(f"model: ratio method fails for I {intensity}, {a} / {b}")
    return len(triples)


def shared_corners(item):
    """The corners of the shared weights that an echo reaches."""
    hood, background = item["hood"], item["background"]
    weights = [max(v - background, 0) for v in hood]
    rise, fall = hood[2] - hood[1], hood[2] - hood[3]
    corners = set()
    if fall == 0:
        corners.add("tie")
    if reduction(rise | fall, DROP_BITS):
        corners.add("drops reduced")
    if reduction(weights[2], WEIGHT_BITS):
        corners.add("weights reduced")
    else:
        corners.add("weights whole")
    if weights[0] > weights[2] or weights[4] > weights[2]:
        corners.add("outer weight capped")
    if weights[0] == weights[2] or weights[4] == weights[2]:
        corners.add("outer weight at the peak weight")
    if (rise | fall) >> reduction(rise | fall, DROP_BITS) and not rise >> reduction(rise | fall,
                                                                                    DROP_BITS):
        corners.add("rise reduced to 0")
    if max(rise, fall) == (1 << DROP_BITS) - 1:
        corners.add("largest whole drop")
    if max(rise, fall) == 1 << DROP_BITS:
        corners.add("smallest reduced drop")
    if weights[2] == (1 << WEIGHT_BITS) - 1:
        corners.add("largest whole peak weight")
    if weights[2] == 1 << WEIGHT_BITS:
        corners.add("smallest reduced peak weight")
    return corners


SHARED_CORNERS = {"tie", "drops reduced", "weights reduced", "weights whole",
                  "outer weight capped", "outer weight at the peak weight", "rise reduced to 0",
                  "largest whole drop", "smallest reduced drop", "largest whole peak weight",
                  "smallest reduced peak weight"}


# ECHO SHAPES
def valid_echo(hood, background):
    return hood[2] > hood[1] and hood[2] >= hood[3] and hood[2] > background


def echo_parabola(rng, stats):
    """Samples of a parabola with its vertex at a known sub-bin position."""
    while True:
        offset = rng.uniform(-0.5, 0.5)
        height = rng.uniform(3e4, 1.6e10)
        curvature = height * rng.uniform(0.01, 0.3)
        floor = int(rng.integers(-16000, 16000))
        hood = [int(round(height - curvature * (j - offset) ** 2)) + floor for j in range(-2, 3)]
        background = floor - int(rng.integers(0, 16000))
        if valid_echo(hood, background):
            return hood, background, ("parabola", offset)


def echo_gaussian(rng, stats):
    """Samples of a Gaussian pulse, the usual centroid case."""
    while True:
        offset = rng.uniform(-0.5, 0.5)
        height = rng.uniform(8000, 1.6e9)
        width = rng.uniform(0.5, 2.5)
        background = int(rng.integers(-80000, 800000))
        hood = [int(round(height * np.exp(-0.5 * ((j - offset) / width) ** 2))) + background
                for j in range(-2, 3)]
        if valid_echo(hood, background):
            return hood, background, ("gaussian", offset)


def echo_extreme(rng, stats):
    """Full-range values, including the widest differences the formats allow."""
    while True:
        choice = int(rng.integers(0, 4))
        if choice == 0:
            hood = [FILTERED_MIN, FILTERED_MIN, FILTERED_MAX, FILTERED_MIN, FILTERED_MIN]
            background = FILTERED_MIN
        elif choice == 1:
            hood = [FILTERED_MAX, FILTERED_MIN, FILTERED_MAX, FILTERED_MAX, FILTERED_MAX]
            background = FILTERED_MIN
        elif choice == 2:
            hood = [FILTERED_MIN, FILTERED_MAX - 1, FILTERED_MAX, FILTERED_MIN, FILTERED_MAX]
            background = int(rng.integers(FILTERED_MIN, 0))
        else:
            hood = [int(v) for v in rng.integers(FILTERED_MIN, FILTERED_MAX, 5, dtype=np.int64)]
            background = int(rng.integers(FILTERED_MIN, FILTERED_MAX, dtype=np.int64))
        if valid_echo(hood, background):
            return hood, background, ("extreme", None)


def echo_outside(rng, stats):
    """An echo beside a segment end, whose outside neighbours read as B."""
    hood, background, _ = echo_gaussian(rng, stats)
    if rng.random() < 0.5:
        hood[0] = background
    else:
        hood[4] = background
    return hood, background, ("outside", None)


def echo_halfway(rng, stats):
    """A parabolic delta that lands exactly on k + 1/2, to check the rounding direction."""
    # With rise = n (65 + 2k) and fall = n (63 - 2k), 32 (rise - fall) / (rise + fall) is k + 1/2.
    k = int(rng.integers(-32, 32))
    n = int(rng.integers(1, 1 << 20))
    peak = int(rng.integers(1 << 31, 1 << 34))
    left = peak - n * (65 + 2 * k)
    right = peak - n * (63 - 2 * k)
    hood = [left - 5, left, peak, right, right - 5]
    return hood, left - 100, ("halfway", None)


def echo_tie(rng, stats):
    """A Gaussian whose peak ties or nearly ties one neighbour, so one outer weight takes almost
    all or almost none of its share."""
    hood, background, _ = echo_gaussian(rng, stats)
    drop = int(rng.choice([0, 1, int(rng.integers(2, 1 << 12))]))
    if rng.random() < 0.5:
        # Tie or near tie on the right, u[-2] near 0
        hood[3] = hood[2] - drop
    else:
        # Near tie on the left, u[2] near 0
        hood[1] = hood[2] - max(1, drop)
    if valid_echo(hood, background):
        return hood, background, ("tie", None)
    return echo_tie(rng, stats)


def echo_flat(rng, stats):
    """A flat top of a few hundred counts, as a sparse histogram gives: a tie or near tie, small
    drops, and now and then an outer value above the peak, as a radius of 1 allows."""
    peak = int(rng.integers(2000, 60000))
    background = int(rng.integers(0, peak // 2))
    rise = int(rng.choice([1, int(rng.integers(1, 64)), int(rng.integers(64, 4000))]))
    fall = int(rng.choice([0, 1, int(rng.integers(1, 64)), int(rng.integers(64, 4000))]))
    outer = [peak - rise - int(rng.integers(0, 4000)), peak - fall - int(rng.integers(0, 4000))]
    for side in (0, 1):
        if rng.random() < 0.2:
            outer[side] = peak + int(rng.integers(1, 20000))
    hood = [outer[0], peak - rise, peak, peak - fall, outer[1]]
    return hood, background, ("flat", None)


def echo_edge(rng, stats):
    """Drops and peak weight on either side of their reduction, and outer values equal to the
    peak or just above it."""
    while True:
        peak = int(rng.integers(-(1 << 36), 1 << 36))
        weight = int(rng.choice([(1 << WEIGHT_BITS) - 1, 1 << WEIGHT_BITS,
                                 int(rng.integers(1, 1 << 30))]))
        edges = [(1 << DROP_BITS) - 1, 1 << DROP_BITS]
        rise = int(rng.choice(edges + [1, int(rng.integers(1, 1 << 20))]))
        fall = int(rng.choice(edges + [0, int(rng.integers(0, 1 << 20))]))
        outer = [peak - int(rng.integers(0, 1 << 20)) for _ in range(2)]
        for side in (0, 1):
            outer[side] = int(rng.choice([peak, peak + 1, outer[side]]))
        hood = [outer[0], peak - rise, peak, peak - fall, outer[1]]
        background = peak - weight
        if valid_echo(hood, background):
            return hood, background, ("edge", None)


SHAPES = [echo_parabola, echo_gaussian, echo_extreme, echo_outside, echo_halfway, echo_tie,
          echo_flat, echo_edge]


def echo_with_intensity(rng, intensity):
    """A Gaussian-like echo whose y[i] - Bc is I * 256 plus less than 256."""
    peak = int(rng.integers(-(1 << 30), 1 << 30))
    drops = [int(v) for v in rng.integers(1, 1 << 20, 4)]
    hood = [peak - drops[0] - drops[1], peak - drops[1], peak, peak - drops[2] + 1,
            peak - drops[2] - drops[3]]
    background = peak - (intensity << 8) - int(rng.integers(1 if intensity == 0 else 0, 256))
    assert valid_echo(hood, background)
    return hood, background


# SHIFTS AND SHOT COUNTS
# Drawn from their own generator, so the echoes of every frame stay as they were without them.

def counts_of_slots(fired):
    """count[s], the fired slots n with n mod 2^s = 0."""
    slots = np.flatnonzero(fired)
    return [int(np.count_nonzero(slots % (1 << s) == 0)) for s in range(NUM_SHIFTS)]


def draw_counts(rng):
    kind = int(rng.integers(0, 4))
    if kind == 0:
        shots = int(rng.integers(16, COUNT_MAX + 1))
        return [-(-shots >> s) for s in range(NUM_SHIFTS)]
    if kind == 1:
        shots = int(rng.integers(16, 20000))
        return counts_of_slots(rng.random(shots) >= rng.uniform(0.0, 0.9))
    if kind == 2:
        # Any counts below 2^16, also a count[s] above count[0]
        return [int(v) for v in rng.integers(0, COUNT_MAX + 1, NUM_SHIFTS)]
    counts = [int(rng.integers(1, COUNT_MAX + 1))] + [int(v) for v in rng.integers(0, 4, 7)]
    return counts


def draw_shifts(rng, frame_index):
    if frame_index % 3 == 0:
        return [0] * NUM_CHANNELS
    return [int(v) for v in rng.integers(0, NUM_SHIFTS, NUM_CHANNELS)]


# Corner frames of intensity scaling. Every channel runs shift c mod 8, and each shift lists the
# intensities I that its echoes take in turn. They land exactly on an integer quotient, on the
# saturation point and one past it, on a ratio of exactly 1 or below 1, on count[s_c] = 0, and
# on a frame without shots, whose unshifted channels still report I.
SCALE_PLANS = [
    {"counts": [65535, 1, 3, 0, 65535, 2, 7, 65534],
     "intensities": [[0, 1, 65535, 12345],
                     [0, 1, 2, 65535],
                     [3, 4, 65535, 21845],
                     [1, 65535, 500, 0],
                     [1, 65534, 65535, 4096],
                     [1, 2, 3, 65535],
                     [7, 14, 6, 65535],
                     [65534, 65535, 1, 32767]]},
    {"counts": [1000, 3, 7, 999, 1001, 65535, 0, 1],
     "intensities": [[65535, 1000, 1, 0],
                     [195, 196, 197, 3],
                     [455, 7, 462, 65535],
                     [999, 998, 65535, 1],
                     [1001, 1000, 65535, 2],
                     [65535, 65534, 66, 1],
                     [65535, 1, 0, 777],
                     [65, 66, 1, 0]]},
    {"counts": [0] * NUM_SHIFTS,
     "intensities": [[5, 65535, 0, 1]] * NUM_SHIFTS},
]


def make_frame(rng, index, plan, shots_rng):
    windowed_channels = set(int(c) for c in rng.choice(NUM_CHANNELS, 24, replace=False))
    frame = {
        "index": index,
        "buffer": index % 2,
        "centre": plan.get("centre", int(rng.integers(0, 16))),
        "bin_shift": plan.get("bin_shift", int(rng.choice([0, 1, 2, 3, 4, 7]))),
        "zoom_shift": plan.get("zoom_shift", int(rng.integers(0, 4))),
        "interp": plan.get("interp", int(rng.integers(0, 2))),
        "offsets": [int(v) for v in rng.integers(-(1 << 15), 1 << 15, NUM_CHANNELS)],
        "starts": [[int(v) for v in rng.integers(0, 1 << 14, 2)] for _ in range(NUM_CHANNELS)],
        "channels": [],
    }
    frame["spatial"] = plan.get("spatial", False)
    frame["shifts"] = [0] * NUM_CHANNELS
    frame["counts"] = [0] * NUM_SHIFTS
    if "offset" in plan:
        frame["offsets"] = [plan["offset"]] * NUM_CHANNELS
    if "offset_span" in plan:
        span = plan["offset_span"]
        frame["offsets"] = [int(v) for v in rng.integers(-span, span + 1, NUM_CHANNELS)]
    channels = sorted(int(c) for c in rng.choice(NUM_CHANNELS, plan.get("channels", 10),
                                                 replace=False))
    if "intensities" in plan:
        channels = list(range(NUM_CHANNELS))
    for channel in channels:
        windowed = channel in windowed_channels and plan.get("windowed", True)
        count = plan.get("echoes", int(rng.integers(0, 5)))
        echoes = []
        for echo in range(count):
            shape = SHAPES[plan["shapes"][int(rng.integers(0, len(plan["shapes"])))]]
            hood, background, truth = shape(rng, None)
            if "intensities" in plan:
                intensity = plan["intensities"][channel % NUM_SHIFTS][echo]
                hood, background = echo_with_intensity(rng, intensity)
                truth = ("intensity", intensity)
            if "bin" in plan:
                bin_index = plan["bin"]
            elif windowed:
                bin_index = int(rng.integers(1, 511)) + SEGMENT_BINS * int(rng.integers(0, 2))
            else:
                bin_index = int(rng.integers(1, 1023))
            sigma = int(rng.choice([0, int(rng.integers(1, 1 << 26)), int(rng.integers(1, 64)),
                                    int(rng.integers(0, SIGMA_MAX + 1, dtype=np.int64))]))
            if rng.random() < 0.25:
                # Land the confidence on or next to its saturation point.
                scale = int(rng.choice([255, 256, 257]))
                sigma = max(1, min(SIGMA_MAX, ((hood[2] - background) << 11) // scale))
            echoes.append({"channel": channel, "echo": echo, "bin": bin_index, "hood": hood,
                           "background": background, "sigma": sigma, "windowed": windowed,
                           "truth": truth})
        frame["channels"].append({"channel": channel, "windowed": windowed, "echoes": echoes,
                                  "saturated": bool(rng.random() < 0.3),
                                  "pileup": bool(rng.random() < 0.3)})
    assign_shots(shots_rng, frame, plan)
    if "targets" in plan:
        # Pick each channel's zero offset so its first echo lands exactly on a clamp edge.
        for number, channel in enumerate(frame["channels"]):
            if channel["echoes"]:
                first = channel["echoes"][0]
                frame["offsets"][channel["channel"]] = 0
                base = point(frame, first)[1]
                target = plan["targets"][number % len(plan["targets"])]
                frame["offsets"][channel["channel"]] = target - base
                if not -(1 << 15) <= target - base < (1 << 15):
                    raise SystemExit("model: clamp-edge offset out of range")
    if "position_targets" in plan:
        # Pick o_t so that the first echo's aligned track position lands on or beside a clamp
        # edge, with a random remainder below half a tick.
        for number, channel in enumerate(frame["channels"]):
            if channel["echoes"]:
                first = channel["echoes"][0]
                frame["offsets"][channel["channel"]] = 0
                raw_ticks = point(dict(frame, spatial=False), first)[6]
                target = plan["position_targets"][number % len(plan["position_targets"])]
                ticks = raw_ticks - target
                offset = 64 * ticks + int(rng.integers(-32, 32))
                if not -(1 << 15) <= offset < (1 << 15) or offset_ticks(offset) != ticks:
                    raise SystemExit("model: position-edge offset out of range")
                frame["offsets"][channel["channel"]] = offset
    return frame


PLANS = [
    {"shapes": [0], "interp": 0, "echoes": 4},
    {"shapes": [1], "interp": 1, "echoes": 4},
    {"shapes": [4], "interp": 0},
    {"shapes": [2, 3], "interp": 1},
    {"shapes": [5], "interp": 1, "echoes": 4, "half_shifted": True},
    {"shapes": [2, 3], "interp": 0},
    {"shapes": [0, 1], "bin": 1, "centre": 15, "offset": -(1 << 15), "windowed": False},
    {"shapes": [0, 1], "bin": 1022, "bin_shift": 7, "offset": (1 << 15) - 1, "windowed": False},
    {"shapes": [0, 1, 2, 3, 4, 5, 6], "channels": 64, "echoes": 4},
    {"shapes": [0, 1], "channels": 12, "echoes": 1, "windowed": False, "bin_shift": 0,
     "bin": 300, "centre": 0, "targets": [-1, 0, 1]},
    {"shapes": [0, 1], "channels": 12, "echoes": 1, "windowed": False, "bin_shift": 4,
     "bin": 1022, "centre": 0, "targets": [DISTANCE_MAX - 1, DISTANCE_MAX, DISTANCE_MAX + 1]},
    {"shapes": [6], "interp": 1, "channels": 32, "echoes": 4, "half_shifted": True},
    {"shapes": [7], "interp": 1, "channels": 32, "echoes": 4, "half_shifted": True},
]


# Frames of a SPATIAL profile, added with --spatial: several-tick offsets, the extremes of o_t,
# remainders on both sides of a half tick, and aligned positions on both clamp edges.
SPATIAL_PLANS = [
    {"shapes": [0, 1], "spatial": True, "offset_span": 640, "channels": 16},
    {"shapes": [0, 1, 2, 3, 4, 5], "spatial": True, "channels": 64, "echoes": 4},
    {"shapes": [0, 1], "spatial": True, "offset": -(1 << 15), "windowed": False},
    {"shapes": [0, 1], "spatial": True, "offset": (1 << 15) - 1, "windowed": False},
    {"shapes": [0, 1], "spatial": True, "offset": 31, "windowed": False},
    {"shapes": [0, 1], "spatial": True, "offset": 32, "windowed": False},
    {"shapes": [0, 1], "spatial": True, "offset": -33, "windowed": False},
    {"shapes": [0, 1], "spatial": True, "offset": -32, "windowed": False},
    {"shapes": [0, 1], "spatial": True, "channels": 12, "echoes": 1, "windowed": False,
     "bin_shift": 0, "bin": 300, "centre": 0, "position_targets": [-1, 0, 1]},
    {"shapes": [0, 1], "spatial": True, "channels": 12, "echoes": 1, "windowed": False,
     "bin_shift": 4, "bin": 1022, "centre": 0,
     "position_targets": [POSITION_MAX - 1, POSITION_MAX, POSITION_MAX + 1]},
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=16)
    parser.add_argument("--out", required=True)
    parser.add_argument("--full", action="store_true", help="four echoes in every channel")
    parser.add_argument("--spatial", action="store_true",
                        help="add frames of a SPATIAL profile, and make most random frames SPATIAL")
    parser.add_argument("--ue", action="store_true",
                        help="flag some channels by an uncorrectable error: no echoes, the flag on "
                        "the channel end")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    plans = PLANS + [{"shapes": [0, 1, 2, 3, 4, 5, 6, 7]}] * max(0, args.frames - len(PLANS))
    if args.full:
        plans = [{"shapes": [0, 1, 2, 3, 4, 5], "channels": 64, "echoes": 4}] * args.frames
    else:
        plans = plans + [dict(plan, shapes=[0, 1], echoes=4) for plan in SCALE_PLANS]
    if args.spatial:
        plans = [dict(plan, spatial=plan.get("spatial", index % 4 != 3))
                 for index, plan in enumerate(plans + SPATIAL_PLANS)]
    shots_rng = np.random.default_rng(args.seed + 1000)
    frames = [make_frame(rng, index, plan, shots_rng) for index, plan in enumerate(plans)]
    method_checks = ratio_method_holds(np.random.default_rng(args.seed + 2000), 20000)
    # UE flags come from their own generator, so the frames stay as they are without --ue
    ue_rng = np.random.default_rng(args.seed + 3000)
    ue_channels = 0
    for frame in frames:
        for number, channel in enumerate(frame["channels"]):
            last = number == len(frame["channels"]) - 1
            channel["ue"] = args.ue and (ue_rng.random() < 0.15 or (last and frame["index"] % 3 == 0))
            ue_channels += channel["ue"]
    configs, channel_lines, items, expected = [], [], [], []
    scale_seen = set()
    shared_seen = {False: set(), True: set()}  # by s_c > 0
    stats = {"echoes": 0, "negative": 0, "saturated": 0, "position_edges": 0,
             "aligned": 0, "aligned_edges": 0,
             "worst_parabola": 0.0,
             "worst_gaussian": 0.0, "deltas": set()}
    for frame in frames:
        configs.append(" ".join([str(int(frame[key])) for key in ("index", "buffer", "centre",
                                                                    "bin_shift", "zoom_shift",
                                                                    "interp", "spatial")]
                                + [str(count) for count in frame["counts"]]))
        for channel in range(NUM_CHANNELS):
            starts = frame["starts"][channel]
            channel_lines.append(f"{frame['index']} {channel:x} {starts[0]:x} {starts[1]:x} "
                                 f"{frame['offsets'][channel] & 0xFFFF:04x} "
                                 f"{frame['shifts'][channel]}")
        for channel in frame["channels"]:
            flags = [int(channel["windowed"]), int(channel["saturated"]), int(channel["pileup"])]
            ue = int(channel["ue"])
            echoes = [] if ue else channel["echoes"]
            count = len(echoes)
            for echo in echoes:
                delta, raw, distance, raw_intensity, confidence, window, position = point(frame,
                                                                                          echo)
                shift = frame["shifts"][channel["channel"]]
                counts = frame["counts"]
                intensity = scaled_intensity(raw_intensity, shift, counts)
                if shift == 0:
                    scale_seen.add("unscaled")
                    if counts[0] == 0 and raw_intensity:
                        scale_seen.add("unscaled without shots")
                elif counts[shift] == 0:
                    scale_seen.add("no shots")
                elif raw_intensity * counts[0] >= (INTENSITY_MAX + 1) * counts[shift]:
                    scale_seen.add("saturated")
                    if raw_intensity == INTENSITY_MAX:
                        scale_seen.add("I at its maximum saturated")
                elif raw_intensity * counts[0] % counts[shift] == 0 and raw_intensity:
                    if (counts[0] << 32) % counts[shift]:
                        scale_seen.add("whole quotient from an inexact ratio")
                    if intensity == INTENSITY_MAX:
                        scale_seen.add("exactly the maximum")
                else:
                    scale_seen.add("scaled")
                if shift and counts[shift] and raw_intensity:
                    if counts[shift] == counts[0]:
                        scale_seen.add("ratio of one")
                    elif counts[shift] > counts[0]:
                        scale_seen.add("ratio below one")
                stats["echoes"] += 1
                stats["negative"] += raw < 0
                stats["saturated"] += raw > DISTANCE_MAX
                stats["position_edges"] += position in (0, POSITION_MAX)
                stats["aligned"] += aligned(frame, echo)
                stats["aligned_edges"] += aligned(frame, echo) and position in (0, POSITION_MAX)
                stats["deltas"].add(delta)
                if frame["interp"] == 1:
                    shared_seen[shift > 0] |= shared_corners(echo)
                kind, truth = echo["truth"]
                if kind == "parabola" and frame["interp"] == 0:
                    stats["worst_parabola"] = max(stats["worst_parabola"],
                                                  abs(delta / 64 - truth))
                items.append(" ".join([str(frame["index"]), str(ITEM_ECHO), str(frame["buffer"]),
                                       f"{channel['channel']:x}", str(echo["echo"]),
                                       f"{echo['bin']:x}"]
                                      + [hex40(v) for v in echo["hood"]]
                                      + [hex40(echo["background"]), f"{echo['sigma']:x}"]
                                      + [str(f) for f in flags] + [str(count), "0"]))
                expected.append(" ".join(str(v) for v in [
                    ITEM_ECHO, frame["buffer"], f"{channel['channel']:x}", echo["echo"],
                    f"{distance:x}", f"{position:x}", f"{intensity:x}", f"{raw_intensity:x}",
                    f"{confidence:x}"]
                    + flags[:1]
                    + [window] + flags[1:] + [count, 0]))
            items.append(" ".join([str(frame["index"]), str(ITEM_CHANNEL_END),
                                   str(frame["buffer"]), f"{channel['channel']:x}", "0", "0"]
                                  + ["0"] * 7 + [str(f) for f in flags] + [str(count), str(ue)]))
            expected.append(" ".join(str(v) for v in [
                ITEM_CHANNEL_END, frame["buffer"], f"{channel['channel']:x}", 0, 0, 0, 0, 0, 0]
                + flags[:1] + [0] + flags[1:] + [count, ue]))
        last = frame["channels"][-1]["channel"]
        items.append(" ".join([str(frame["index"]), str(ITEM_FRAME_END), str(frame["buffer"]),
                               f"{last:x}", "0", "0"] + ["0"] * 7 + ["0", "0", "0", "0", "0"]))
        expected.append(" ".join(str(v) for v in [ITEM_FRAME_END, frame["buffer"], f"{last:x}",
                                                  0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0]))

    # A parabola sampled on integer bins gives its vertex back to within the rounding of the
    # samples, so the fixed-point delta must sit within one step of 1/64 bin of the truth.
    if not args.full:
        for shifted, name in ((False, "s_c = 0"), (True, "s_c > 0")):
            missing = SHARED_CORNERS - shared_seen[shifted]
            if missing:
                raise SystemExit(f"model: shared centroid corners not reached at {name}: "
                                 f"{sorted(missing)}")
        wanted = {"unscaled", "unscaled without shots", "no shots", "saturated",
                  "I at its maximum saturated", "whole quotient from an inexact ratio",
                  "exactly the maximum", "scaled", "ratio of one", "ratio below one"}
        if wanted - scale_seen:
            raise SystemExit(f"model: scaling corners not reached: {sorted(wanted - scale_seen)}")
    if stats["worst_parabola"] > 1.5 / 64:
        raise SystemExit(f"model: parabolic delta off by {stats['worst_parabola'] * 64:.2f}/64")
    if args.ue:
        if not ue_channels:
            raise SystemExit("model: no channel flagged by a UE")
        print(f"model: {ue_channels} channels flagged by a UE")
    for name, lines in (("config.txt", configs), ("channels.txt", channel_lines),
                        ("items.txt", items), ("expected.txt", expected)):
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "counts.txt"), "w") as handle:
        handle.write(f"{len(configs)} {len(items)} {len(expected)}\n")
    print(f"model: {len(frames)} frames, {stats['echoes']} echoes, {stats['negative']} negative "
          f"and {stats['saturated']} saturating distances, {stats['position_edges']} positions on "
          f"a clamp, delta from {min(stats['deltas'])} to {max(stats['deltas'])}, shared centroid "
          f"corners {len(shared_seen[False])} at s_c = 0 and {len(shared_seen[True])} above, parabolic vertex error at most "
          f"{stats['worst_parabola'] * 64:.3f}/64 bin, {stats['aligned']} aligned echoes "
          f"({stats['aligned_edges']} with the position on a clamp), ratio method checked on "
          f"{method_checks} triples")


if __name__ == "__main__":
    main()
