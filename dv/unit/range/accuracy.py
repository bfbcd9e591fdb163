#!/usr/bin/env python3
"""Range error of the fixed-point chain against float64 formulas, per interpolation method, with
pile-up correction on and off, on scenes like the range_accuracy case."""
import argparse
import importlib.util
import math
import os
from fractions import Fraction

import numpy as np
from scipy.signal import lfilter

UNIT_DIR = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def load(name, path):
    spec = importlib.util.spec_from_file_location(name, os.path.join(UNIT_DIR, path))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


bgest = load("bgest_model", "bgest/model.py")
peak = load("peak_model", "peak/model.py")
ranging = load("range_model", "range/model.py")

NUM_BINS = 1024
TICKS = 8192
TAPS = [1, 2, 3, 2, 1]
CENTRE = 2
THRESHOLD_K = 96
RADIUS = 2
SHOTS = 21
DEAD_TIME = 16
BIN_SHIFT = 3
AMBIENT_START, AMBIENT_LENGTH = 896, 128
AMBIENT_PER_TICK = 0.002
TARGET = 1 / 64  # bin, 99.9th percentile
BIN = 64 << BIN_SHIFT  # one bin in 1/64 tick


# SCENE
def histogram(rng):
    """One channel and frame: Poisson ambient and three targets of 8 ticks r.m.s."""
    ticks = np.zeros(TICKS, dtype=np.int64)
    delays = []
    while len(delays) < 3:
        delay = float(rng.uniform(300, 7000))
        if all(abs(delay - other) > 600 for other in delays):
            delays.append(delay)
    targets = [(delay, float(rng.uniform(0.6, 1.6))) for delay in delays]
    for _ in range(SHOTS):
        np.add.at(ticks, rng.integers(0, TICKS, size=rng.poisson(AMBIENT_PER_TICK * TICKS)), 1)
        for delay, photons in targets:
            times = np.rint(rng.normal(delay, 8.0, size=rng.poisson(photons))).astype(int)
            np.add.at(ticks, times[(times >= 0) & (times < TICKS)], 1)
    return np.minimum(ticks.reshape(NUM_BINS, TICKS // NUM_BINS).sum(axis=1), 0xFFFF)


# FIXED POINT
def fixed_echoes(hist, pileup, centroid):
    if pileup:
        values, _, _ = bgest.correct([int(h) for h in hist], SHOTS, DEAD_TIME)
    else:
        values = [int(h) << 8 for h in hist]
    ambient = (sum(values[AMBIENT_START:AMBIENT_START + AMBIENT_LENGTH]) << 8) // AMBIENT_LENGTH
    y = [int(v) for v in np.convolve(np.array(values, dtype=np.int64),
                                     np.array(TAPS, dtype=np.int64))[:NUM_BINS]]
    background = ambient * sum(TAPS)
    sigma = math.isqrt((ambient * sum(t * t for t in TAPS)) << 16)
    limit = background + ((THRESHOLD_K * sigma) >> 4)
    carried = peak.saturate(background >> 8)
    ranked = sorted(peak.candidates_by_rule(y, False, RADIUS), key=lambda i: (-y[i], i))[:4]
    frame = {"interp": int(centroid), "centre": CENTRE, "offsets": [0], "bin_shift": BIN_SHIFT,
             "zoom_shift": 0, "starts": [[0, 0]]}
    echoes = []
    for i in ranked:
        if (y[i] << 8) > limit:
            hood = [y[j] if 0 <= j < NUM_BINS else carried for j in range(i - 2, i + 3)]
            item = {"hood": hood, "background": carried, "sigma": sigma, "bin": i, "channel": 0,
                    "windowed": False}
            echoes.append((i, ranging.point(frame, item)[1]))
    return echoes


# FLOAT64
def float_echoes(hist, pileup, centroid):
    counts = hist.astype(np.float64)
    if pileup:
        prefix = np.concatenate(([0.0], np.cumsum(counts)))[:-1]
        window = prefix - prefix[np.maximum(0, np.arange(NUM_BINS) - DEAD_TIME)]
        live = np.maximum(SHOTS - window, 1.0)
        values = SHOTS * np.log(live / np.maximum(live - counts, 1.0))
    else:
        values = counts
    ambient = float(np.mean(values[AMBIENT_START:AMBIENT_START + AMBIENT_LENGTH]))
    taps = np.array(TAPS, dtype=np.float64)
    y = lfilter(taps, [1.0], values)
    background = ambient * taps.sum()
    limit = background + THRESHOLD_K / 16.0 * np.sqrt(ambient * np.sum(taps * taps))
    ranked = sorted(peak.candidates_by_rule(list(y), False, RADIUS), key=lambda i: (-y[i], i))
    echoes = []
    for i in ranked[:4]:
        if y[i] <= limit:
            break
        hood = [y[j] if 0 <= j < NUM_BINS else background for j in range(i - 2, i + 3)]
        if centroid:
            weights = np.maximum(np.array(hood) - background, 0.0)
            rise, fall = hood[2] - hood[1], hood[2] - hood[3]
            weights[0] = min(weights[0], weights[2]) * fall / (rise + fall)
            weights[4] = min(weights[4], weights[2]) * rise / (rise + fall)
            delta = float(np.dot(np.arange(-2, 3), weights) / weights.sum())
        else:
            delta = 0.5 * (hood[3] - hood[1]) / (2 * hood[2] - hood[1] - hood[3])
        echoes.append((i, ((i - CENTRE + delta) * 64 + 32) * (1 << BIN_SHIFT)))
    return echoes


def errors_of(fixed, reference):
    """Echoes within one bin of each other are paired, nearest first."""
    errors, moved = [], 0
    unused = list(reference)
    for bin_index, distance in fixed:
        near = [item for item in unused if abs(item[0] - bin_index) <= 1]
        if near:
            best = min(near, key=lambda item: abs(item[0] - bin_index))
            unused.remove(best)
            moved += best[0] != bin_index
            errors.append(abs(distance - best[1]) / BIN)
    return errors, moved


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--channels", type=int, default=1024)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    hists = [histogram(rng) for _ in range(args.channels)]
    failed = False
    for pileup in (0, 1):
        for centroid in (0, 1):
            errors, moved = [], 0
            for hist in hists:
                more, count = errors_of(fixed_echoes(hist, pileup, centroid),
                                        float_echoes(hist, pileup, centroid))
                errors += more
                moved += count
            worst = float(np.percentile(errors, 99.9))
            failed |= worst > TARGET
            method = "centroid" if centroid else "parabolic"
            print(f"TARGET range error {method} pile-up {'on' if pileup else 'off'}: 99.9th "
                  f"percentile {worst:.5f} bin ({worst * 64:.3f}/64) over {len(errors)} echoes, "
                  f"largest {max(errors):.5f}, {moved} with the peak on the next bin")
    print("FAIL range accuracy" if failed else "PASS range accuracy")


if __name__ == "__main__":
    main()
