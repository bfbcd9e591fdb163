#!/usr/bin/env python3
import argparse
import math
import os

import numpy as np
from scipy.ndimage import correlate

NUM_CHANNELS = 64
NUM_BINS = 1024
BINS_PER_GROUP = 4
GROUPS = NUM_BINS // BINS_PER_GROUP
FRAC_BITS = 8
VALUE_MAX = (1 << 26) - 1
AMBIENT_FRAC_BITS = 16
AMBIENT_MAX = (1 << 34) - 1
WEIGHT_MAX = 255
COLS_CODE = {8: 0, 1: 1, 2: 2, 4: 3}

EDGE_OFFSETS = ((-1, 0), (1, 0), (0, -1), (0, 1))
CORNER_OFFSETS = ((-1, -1), (-1, 1), (1, -1), (1, 1))

GAUSSIAN = (4, 2, 1)
IDENTITY = (16, 0, 0)
PLAIN_SUM = (16, 16, 16)


# FILTER RULES
def neighbours(channel, cols):
    rows = NUM_CHANNELS // cols
    row, col = divmod(channel, cols)
    found = []
    for kind, offsets in (("edge", EDGE_OFFSETS), ("corner", CORNER_OFFSETS)):
        for delta_row, delta_col in offsets:
            r, c = row + delta_row, col + delta_col
            if 0 <= r < rows and 0 <= c < cols:
                found.append((r * cols + c, kind))
    return found


def coarse_binned(frame, channel):
    return not frame["windowed"][channel]


def enabled(frame, channel):
    return (frame["mask"] >> channel) & 1 == 1


def filtered(frame, channel):
    return frame["spatial"] and enabled(frame, channel) and coarse_binned(frame, channel)


def present_neighbours(frame, channel):
    return [(n, kind) for n, kind in neighbours(channel, frame["cols"])
            if enabled(frame, n) and coarse_binned(frame, n)]


def gate_level(gate, ambient):
    root = math.isqrt(max(ambient, 1 << AMBIENT_FRAC_BITS) << AMBIENT_FRAC_BITS)
    return (gate * root) >> 12


def filter_channel(frame, channel, stats):
    w_c, w_e, w_k = frame["weights"]
    gate = frame["gate"]
    values = frame["values"]
    x = values[channel]
    level = gate_level(gate, frame["ambients"][channel])
    present = present_neighbours(frame, channel)

    edges_up = np.zeros(NUM_BINS, dtype=np.int64)
    corners_up = np.zeros(NUM_BINS, dtype=np.int64)
    edge_sum = np.zeros(NUM_BINS, dtype=np.int64)
    corner_sum = np.zeros(NUM_BINS, dtype=np.int64)
    for neighbour, kind in present:
        x_n = values[neighbour]
        if gate:
            ungated = x_n <= 2 * x + level
        else:
            ungated = np.ones(NUM_BINS, dtype=bool)
        stats["gated_bins"] += int(np.count_nonzero(~ungated))
        stats["gate_ties"] += int(np.count_nonzero(x_n == 2 * x + level)) if gate else 0
        if kind == "edge":
            edges_up += ungated
            edge_sum += np.where(ungated, x_n, 0)
        else:
            corners_up += ungated
            corner_sum += np.where(ungated, x_n, 0)

    weight = w_c + w_e * (4 - edges_up) + w_k * (4 - corners_up)
    total = weight * x + w_e * edge_sum + w_k * corner_sum
    rounded = (total + 8) >> 4
    clamped = rounded > VALUE_MAX
    stats["clamped_bins"] += int(np.count_nonzero(clamped))
    out = np.minimum(rounded, VALUE_MAX)

    present_edges = sum(kind == "edge" for _, kind in present)
    present_corners = len(present) - present_edges
    centre = w_c + w_e * (4 - present_edges) + w_k * (4 - present_corners)
    ambient = frame["ambients"][channel]
    level_sum = centre * ambient
    variance_sum = centre * centre * ambient
    saturated = frame["saturated"][channel]
    pileup = frame["pileup"][channel]
    ue = frame["ue"][channel]
    for neighbour, kind in present:
        weight_n = w_e if kind == "edge" else w_k
        level_sum += weight_n * frame["ambients"][neighbour]
        variance_sum += weight_n * weight_n * frame["ambients"][neighbour]
        if weight_n:
            saturated |= frame["saturated"][neighbour]
            pileup |= frame["pileup"][neighbour]
            ue |= frame["ue"][neighbour]
        elif frame["ue"][neighbour]:
            stats["ue_unweighted"] += 1
    stats["ue_spread"] += ue and not frame["ue"][channel]
    present_channels = {n for n, _ in present}
    stats["ue_absent"] += any(frame["ue"][n] and n not in present_channels
                              for n, _ in neighbours(channel, frame["cols"]))
    if clamped.any():
        saturated = 1
    new_ambient = level_sum >> 4
    new_variance = variance_sum >> 8
    stats["ambient_clamps"] += new_ambient > AMBIENT_MAX
    stats["variance_clamps"] += new_variance > AMBIENT_MAX
    stats["edge_channels"] += len(present) < 8
    info = {"ambient": min(AMBIENT_MAX, new_ambient), "ambient_var": min(AMBIENT_MAX, new_variance),
            "saturated": saturated, "pileup": pileup, "ue": ue}
    return out, total, info


def run_frame(frame, stats):
    outputs = []
    infos = []
    totals = {}
    for channel in range(NUM_CHANNELS):
        ambient = frame["ambients"][channel]
        if filtered(frame, channel):
            values, total, info = filter_channel(frame, channel, stats)
            totals[channel] = total
            stats["filtered_channels"] += 1
        else:
            values = frame["values"][channel].copy()
            info = {"ambient": ambient, "ambient_var": ambient, "saturated": frame["saturated"][channel],
                    "pileup": frame["pileup"][channel], "ue": frame["ue"][channel]}
        info.update(buffer=frame["buffer"], channel=channel, windowed=int(frame["windowed"][channel]),
                    last_in_frame=int(channel == NUM_CHANNELS - 1))
        outputs.append(values)
        infos.append(info)
    if frame["spatial"] and frame["gate"] == 0:
        cross_check(frame, totals)
        stats["cross_checked_frames"] += 1
    return outputs, infos


def cross_check(frame, totals):
    """With the gate off the sum is a 3 x 3 correlation over the presence-masked grid, plus the
    weight of every absent neighbour on the centre."""
    cols = frame["cols"]
    rows = NUM_CHANNELS // cols
    w_c, w_e, w_k = frame["weights"]
    presence = np.array([enabled(frame, c) and coarse_binned(frame, c) for c in range(NUM_CHANNELS)])
    grid = (frame["values"] * presence[:, None]).reshape(rows, cols, NUM_BINS).astype(np.float64)
    kernel = np.array([[w_k, w_e, w_k], [w_e, w_c, w_e], [w_k, w_e, w_k]], dtype=np.float64)
    summed = correlate(grid, kernel[:, :, None], mode="constant", cval=0.0)
    summed = summed.reshape(NUM_CHANNELS, NUM_BINS)
    for channel, total in totals.items():
        present = present_neighbours(frame, channel)
        edges = sum(kind == "edge" for _, kind in present)
        moved = w_e * (4 - edges) + w_k * (4 - (len(present) - edges))
        # Sums stay below 2^53, so float64 is exact here.
        reference = summed[channel].astype(np.int64) + moved * frame["values"][channel]
        assert np.array_equal(reference, total), f"correlation disagrees on channel {channel}"


# STIMULUS
def random_mask(rng, holes):
    mask = (1 << NUM_CHANNELS) - 1
    for channel in rng.choice(NUM_CHANNELS, holes, replace=False):
        mask &= ~(1 << int(channel))
    return mask


def channel_values(rng, kind, level, echo_bins):
    if kind == "zero":
        return np.zeros(NUM_BINS, dtype=np.int64)
    if kind == "max":
        return np.full(NUM_BINS, VALUE_MAX, dtype=np.int64)
    if kind == "large":
        values = rng.integers(VALUE_MAX // 4, VALUE_MAX + 1, NUM_BINS)
        values[rng.integers(0, NUM_BINS, 64)] = 0
        return values
    if kind == "flat":
        return np.full(NUM_BINS, level << FRAC_BITS, dtype=np.int64)
    values = rng.poisson(level, NUM_BINS) << FRAC_BITS
    values += rng.integers(0, 1 << FRAC_BITS, NUM_BINS)
    for centre, height in echo_bins:
        values[max(0, centre - 2):centre + 3] += height << FRAC_BITS
    return np.minimum(values, VALUE_MAX)


def channel_ambient(rng, kind, level):
    if kind == "zero":
        return 0
    if kind == "small":
        return int(rng.integers(0, 1 << AMBIENT_FRAC_BITS))
    if kind == "huge":
        return int(rng.integers(AMBIENT_MAX // 16, AMBIENT_MAX + 1))
    if kind == "max":
        return AMBIENT_MAX
    return (level << AMBIENT_FRAC_BITS) + int(rng.integers(0, 1 << AMBIENT_FRAC_BITS))


def make_frame(rng, buffer, spatial, cols, weights, gate, holes=0, zoom_share=0.0, scene="normal",
               ambient_kinds=("level",)):
    windowed = [False] * NUM_CHANNELS
    windows = [(0, 0)] * NUM_CHANNELS
    if zoom_share:
        for channel in range(NUM_CHANNELS):
            if rng.random() < zoom_share:
                choice = int(rng.integers(1, 4))
                windows[channel] = (choice & 1, choice >> 1)
                windowed[channel] = True
    wall = int(rng.integers(40, NUM_BINS - 40))
    bright = int(rng.integers(0, NUM_CHANNELS))
    values = []
    ambients = []
    for channel in range(NUM_CHANNELS):
        level = int(rng.integers(0, 60))
        if scene == "flat":
            kind, echoes = "flat", []
            level = 37
        elif scene == "large":
            kind, echoes = ["large", "max", "normal"][channel % 3], []
        elif scene == "mixed":
            kind = ["normal", "normal", "large", "zero", "max", "normal"][int(rng.integers(0, 6))]
            echoes = [(int(rng.integers(0, NUM_BINS)), int(rng.integers(0, 1 << 14)))]
        else:
            kind = "normal"
            # A weak wall across every channel, and a road sign of 2,000 counts on one of them
            echoes = [(wall, int(rng.integers(4, 12))),
                      (int(rng.integers(0, NUM_BINS)), int(rng.integers(0, 200)))]
            if channel == bright:
                echoes.append((wall + 20, 2000))
        values.append(channel_values(rng, kind, level, echoes))
        ambients.append(channel_ambient(rng, ambient_kinds[int(rng.integers(0, len(ambient_kinds)))],
                                        level))
    return {"buffer": buffer, "spatial": spatial, "cols": cols, "zoom": zoom_share > 0,
            "mask": random_mask(rng, holes), "windowed": windowed, "windows": windows,
            "weights": tuple(weights), "gate": gate, "values": np.array(values, dtype=np.int64),
            "ambients": ambients,
            "saturated": [int(v) for v in rng.integers(0, 2, NUM_CHANNELS) * (rng.random(NUM_CHANNELS) < 0.2)],
            "pileup": [int(v) for v in rng.integers(0, 2, NUM_CHANNELS) * (rng.random(NUM_CHANNELS) < 0.2)]}


def random_weights(rng):
    weights = [int(w) for w in rng.integers(0, WEIGHT_MAX + 1, 3)]
    weights[int(rng.integers(0, 3))] = 0
    if not any(weights):
        weights[0] = 1
    return weights


def build_frames(rng):
    every_ambient = ("level", "level", "zero", "small", "huge", "max")
    frames = []

    def add(*args, **kwargs):
        frames.append(make_frame(rng, len(frames) % 2, *args, **kwargs))

    add(True, 8, GAUSSIAN, 16, holes=5, ambient_kinds=every_ambient)
    add(False, int(rng.choice([1, 2, 4, 8])), random_weights(rng), int(rng.integers(0, 256)), holes=7,
        scene="mixed", ambient_kinds=every_ambient)
    add(True, 1, IDENTITY, int(rng.integers(1, 256)), holes=6, scene="mixed", ambient_kinds=every_ambient)
    add(True, 2, PLAIN_SUM, 0, holes=3, scene="large", ambient_kinds=("huge", "max", "level"))
    add(True, 4, random_weights(rng), int(rng.integers(1, 64)), holes=4, zoom_share=0.3,
        ambient_kinds=every_ambient)
    add(False, 4, GAUSSIAN, 16, holes=2, zoom_share=0.5, scene="mixed", ambient_kinds=every_ambient)
    add(False, 8, PLAIN_SUM, 0, scene="large", ambient_kinds=every_ambient)
    add(True, 8, random_weights(rng), 255, holes=32, ambient_kinds=every_ambient)
    add(True, 2, (0, int(rng.integers(1, 256)), int(rng.integers(0, 256))), int(rng.integers(1, 8)),
        ambient_kinds=("zero", "small", "level"))
    add(True, 1, random_weights(rng), int(rng.integers(1, 256)), holes=10, zoom_share=0.25,
        scene="mixed", ambient_kinds=every_ambient)
    add(True, 4, GAUSSIAN, 0, scene="flat", ambient_kinds=("level",))
    add(False, 2, IDENTITY, 16, holes=1, ambient_kinds=every_ambient)
    return frames


# UE FLAGS
# Drawn from their own generator after the frames, so the frames stay as they are without --ue.
# The extra frames give COLS 8 with a zero edge or corner weight and a zero centre weight.
def add_ue_frames(rng, frames):
    def add(*args, **kwargs):
        frames.append(make_frame(rng, len(frames) % 2, *args, **kwargs))

    add(True, 8, (16, 0, int(rng.integers(1, 256))), 0, holes=6, ambient_kinds=("level",))
    add(True, 8, (16, int(rng.integers(1, 256)), 0), int(rng.integers(1, 64)), holes=6,
        zoom_share=0.2, ambient_kinds=("level",))
    add(True, 4, (0, int(rng.integers(1, 256)), int(rng.integers(1, 256))), 16, holes=3,
        ambient_kinds=("level",))
    add(True, 1, GAUSSIAN, 16, holes=4, ambient_kinds=("level",))


def draw_ue(rng, frames, share):
    for frame in frames:
        frame["ue"] = [int(rng.random() < share) for _ in range(NUM_CHANNELS)]


# VECTOR FILES
def beat_lines(frame, values):
    lines = []
    for channel in range(NUM_CHANNELS):
        last_frame = channel == NUM_CHANNELS - 1
        for group in range(GROUPS):
            last_channel = group == GROUPS - 1
            lanes = values[channel][group * BINS_PER_GROUP:(group + 1) * BINS_PER_GROUP]
            tail = (int(frame["windowed"][channel]), int(last_channel), int(last_channel and last_frame))
            lines.append(" ".join(str(int(v)) for v in (frame["buffer"], channel, group, *lanes, *tail)))
    return lines


def info_line(info):
    return " ".join(str(int(info[key])) for key in ("buffer", "channel", "ambient", "ambient_var", "windowed",
                                                     "saturated", "pileup", "last_in_frame", "ue"))


def config_line(frame):
    valid = [0, 0]
    for channel, (first, second) in enumerate(frame["windows"]):
        valid[0] |= first << channel
        valid[1] |= second << channel
    return " ".join([str(frame["buffer"]), str(int(frame["spatial"])), str(COLS_CODE[frame["cols"]]),
                     str(int(frame["zoom"])), f"{frame['mask']:016x}", f"{valid[0]:016x}",
                     f"{valid[1]:016x}", *(str(w) for w in frame["weights"]), str(frame["gate"])])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=20261224)
    parser.add_argument("--ue", action="store_true",
                        help="flag some channels by an uncorrectable error, with extra frames")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    frames = build_frames(rng)
    ue_rng = np.random.default_rng(args.seed + 1)
    if args.ue:
        add_ue_frames(ue_rng, frames)
    draw_ue(ue_rng, frames, 0.12 if args.ue else 0.0)
    os.makedirs(args.outdir, exist_ok=True)

    stats = dict.fromkeys(("filtered_channels", "gated_bins", "gate_ties", "clamped_bins", "ambient_clamps",
                           "variance_clamps", "edge_channels", "cross_checked_frames", "ue_spread",
                           "ue_unweighted", "ue_absent"), 0)
    config_lines = [str(len(frames))]
    value_lines = []
    expected_lines = []
    info_lines = []
    expected_info_lines = []
    for frame in frames:
        outputs, infos = run_frame(frame, stats)
        config_lines.append(config_line(frame))
        value_lines += beat_lines(frame, frame["values"])
        expected_lines += beat_lines(frame, outputs)
        for channel, info in enumerate(infos):
            original = {"buffer": frame["buffer"], "channel": channel, "ambient": frame["ambients"][channel],
                        "ambient_var": frame["ambients"][channel], "windowed": int(frame["windowed"][channel]),
                        "saturated": frame["saturated"][channel], "pileup": frame["pileup"][channel],
                        "last_in_frame": int(channel == NUM_CHANNELS - 1), "ue": frame["ue"][channel]}
            info_lines.append(info_line(original))
            expected_info_lines.append(info_line(info))
        if frame["spatial"] and frame["weights"] == IDENTITY:
            assert all(np.array_equal(o, v) for o, v in zip(outputs, frame["values"])), "identity changed values"
        if frame["spatial"] and frame["weights"] == GAUSSIAN and frame["gate"] == 0 and \
                np.all(frame["values"] == frame["values"][0, 0]):
            assert all(np.array_equal(o, v) for o, v in zip(outputs, frame["values"])), "flat field moved"

    for name, lines in (("config.txt", config_lines), ("values.txt", value_lines),
                        ("expected.txt", expected_lines), ("infos.txt", info_lines),
                        ("infos_expected.txt", expected_info_lines)):
        with open(os.path.join(args.outdir, name), "w", encoding="ascii") as handle:
            handle.write("\n".join(lines) + "\n")

    # Every corner the vectors exist for must be reached, whatever the seed
    for key in ("gated_bins", "clamped_bins", "ambient_clamps", "variance_clamps", "edge_channels",
                "cross_checked_frames"):
        assert stats[key] > 0, f"no {key} in the vectors"
    if args.ue:
        for key in ("ue_spread", "ue_unweighted", "ue_absent"):
            assert stats[key] > 0, f"no {key} in the vectors"
    print(f"model: {len(frames)} frames, {len(value_lines)} beats, "
          + ", ".join(f"{key} {value}" for key, value in stats.items()))


if __name__ == "__main__":
    main()
