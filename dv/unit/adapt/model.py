#!/usr/bin/env python3
"""Step script and expected AUTO state tables, from the Adaptive shot counts and AUTO state
sections of the interface specification."""
import argparse
import os

import numpy as np

NUM_CHANNELS = 64
NUM_SHIFTS = 8
ITEM_ECHO, ITEM_CHANNEL_END, ITEM_FRAME_END = 0, 1, 2
OFF, MANUAL, AUTO = 0, 1, 2
RISE, FALL, STAY = "rise", "fall", "stay"


def table_hex(table):
    bits = 0
    for channel, shift in enumerate(table):
        bits |= shift << (3 * channel)
    return f"{bits:048x}"


def mask_hex(mask):
    return f"{sum(1 << c for c in range(NUM_CHANNELS) if mask[c]):016x}"


class Profile:
    def __init__(self, rng):
        self.adapt = int(rng.choice([AUTO, AUTO, AUTO, MANUAL, OFF]))
        self.shift_max = int(rng.choice([7, 7, 3, 2, 1, 0, int(rng.integers(0, 8))]))
        self.int_low = int(rng.integers(0, 2000))
        self.int_high = self.int_low * 4 + int(rng.integers(0, 4000))
        self.conf_high = int(rng.integers(0, 256))
        if rng.random() < 0.7:
            self.mask = [True] * NUM_CHANNELS
        else:
            self.mask = [bool(rng.random() < 0.8) for _ in range(NUM_CHANNELS)]


class Config:
    """A committed bank as the unit sees it: ID, both profiles and the SHOTS table."""

    def __init__(self, rng, cfg_id):
        self.cfg_id = cfg_id
        self.profiles = [Profile(rng), Profile(rng)]
        self.shots = [int(rng.choice([0, 0, 1, 2, 3, 7, int(rng.integers(0, 8))]))
                      for _ in range(NUM_CHANNELS)]
        self.interleave = bool(rng.random() < 0.5)

    def line(self):
        return (f"K {self.cfg_id:x} {self.profiles[0].shift_max} {self.profiles[1].shift_max} "
                f"{table_hex(self.shots)}")


class State:
    """AUTO state tables, the ID of the last seeding and the results staged per buffer."""

    def __init__(self):
        self.counts = {}
        self.reset()

    def count(self, what):
        self.counts[what] = self.counts.get(what, 0) + 1

    def reset(self):
        self.tables = [[0] * NUM_CHANNELS for _ in range(2)]
        self.seed_id = None
        self.staged = [None, None]  # (profile, ID, shifts, complete, results) of the frame

    def boundary(self, buffer, config):
        """Seed or apply at a boundary whose new frame takes buffer."""
        staged, self.staged[buffer] = self.staged[buffer], None
        if self.seed_id is None or config.cfg_id != self.seed_id:
            self.seed_id = config.cfg_id
            for p in range(2):
                limit = config.profiles[p].shift_max
                self.tables[p] = [min(s, limit) for s in config.shots]
            return "seed"
        if staged is None:
            return "none"
        profile, cfg_id, shifts, complete, results = staged
        if cfg_id != self.seed_id:
            return "old id"
        table = self.tables[profile]
        limit = config.profiles[profile].shift_max
        for channel, result in results.items():
            s = table[channel]
            if shifts[channel] != s:
                self.count("stale")
                continue
            if not complete[s]:
                self.count("incomplete")
                continue
            self.count(result)
            if result == RISE:
                table[channel] = min(s + 1, limit)
            elif result == FALL:
                table[channel] = max(s - 1, 0)
        return "apply"


def judge(profile, saturated, echoes):
    if saturated:
        return RISE
    if echoes:
        intensity, confidence = echoes[0]
        if intensity >= profile.int_high and confidence >= profile.conf_high:
            return RISE
    if not echoes or echoes[0][0] < profile.int_low:
        return FALL
    return STAY


def draw_echo(rng, profile):
    edges = [profile.int_low, profile.int_low - 1, profile.int_high, profile.int_high - 1]
    intensity = int(rng.choice([int(rng.integers(0, 65536)), int(rng.choice(edges)),
                                int(rng.integers(0, profile.int_high + 200)),
                                int(rng.integers(0, profile.int_low + 50))]))
    intensity = max(0, min(65535, intensity))
    confidence = int(rng.choice([int(rng.integers(0, 256)), profile.conf_high,
                                 max(0, profile.conf_high - 1), 255]))
    return intensity, confidence


def draw_complete(rng):
    """Complete bits of a frame: a slot suppressed at index n clears every shift whose selected
    slots include n, so the clear bits are the shifts below some bound."""
    if rng.random() < 0.8:
        bound = 0
    else:
        bound = int(rng.integers(1, NUM_SHIFTS + 1))
    return [s >= bound for s in range(NUM_SHIFTS)]


def make_frame(rng, buffer, profile_b, config, state, ue_rng, sent=True):
    profile = config.profiles[profile_b]
    if profile.adapt == AUTO:
        shifts = list(state.tables[profile_b])
    elif profile.adapt == MANUAL:
        shifts = [min(s, profile.shift_max) for s in config.shots]
    else:
        shifts = [0] * NUM_CHANNELS
    complete = draw_complete(rng)
    items = []
    results = {}
    for channel in range(NUM_CHANNELS):
        count = int(rng.choice([0, 1, 1, 2, 3, 4]))
        saturated = bool(rng.random() < 0.06)
        echoes = [draw_echo(rng, profile) for _ in range(count)]
        # A flagged channel reports no echoes and stages no result. Its echoes are drawn all the
        # same, so that the frames stay as they are without --ue.
        flagged = ue_rng is not None and ue_rng.random() < 0.15
        if flagged:
            if profile.adapt == AUTO and profile.mask[channel] and sent:
                state.count("ue held saturated" if saturated else "ue held")
            echoes = []
            count = 0
        for echo, (intensity, confidence) in enumerate(echoes):
            items.append(f"P {ITEM_ECHO} {buffer} {channel:x} {echo} {intensity:x} "
                         f"{confidence:x} {int(saturated)} {count} 0")
        items.append(f"P {ITEM_CHANNEL_END} {buffer} {channel:x} 0 0 0 {int(saturated)} {count} "
                     f"{int(flagged)}")
        if profile.adapt == AUTO and profile.mask[channel] and not flagged:
            results[channel] = judge(profile, saturated, echoes)
    items.append(f"P {ITEM_FRAME_END} {buffer} {NUM_CHANNELS - 1:x} 0 0 0 0 0 0")
    # A frame whose items are never sent stages nothing.
    state.staged[buffer] = (profile_b, config.cfg_id, shifts, complete, results) if sent else None
    complete_bits = sum(1 << s for s in range(NUM_SHIFTS) if complete[s])
    snapshot = (f"{config.cfg_id:x} {profile_b} {profile.adapt} {profile.int_low:x} "
                f"{profile.int_high:x} {profile.conf_high:x} {mask_hex(profile.mask)} "
                f"{table_hex(shifts)} {complete_bits:x}")
    return snapshot, items


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=60)
    parser.add_argument("--epochs", type=int, default=2, help="runs of frames between resets")
    parser.add_argument("--commit-pct", type=int, default=15)
    parser.add_argument("--out", required=True)
    parser.add_argument("--ue", action="store_true",
                        help="flag some channels of each frame by an uncorrectable error")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    ue_rng = np.random.default_rng(args.seed + 1) if args.ue else None
    steps = []
    state = State()
    cfg_id = int(rng.integers(1, 256))
    config = Config(rng, cfg_id)
    steps.append(config.line())
    outcomes = {}

    def boundary(number, sent):
        nonlocal config, cfg_id
        if number > 0 and rng.random() < args.commit_pct / 100:
            cfg_id = (cfg_id + 1) % 256
            config = Config(rng, cfg_id)
            steps.append(config.line())
        buffer = number % 2
        profile_b = int(config.interleave and number % 2 == 1)
        before = [list(t) for t in state.tables]
        outcome = state.boundary(buffer, config)
        outcomes[outcome] = outcomes.get(outcome, 0) + 1
        snapshot, items = make_frame(rng, buffer, profile_b, config, state, ue_rng, sent)
        steps.append(f"B {buffer} {profile_b} {table_hex(state.tables[profile_b])} "
                     f"{table_hex(before[0])} {table_hex(before[1])} "
                     f"{table_hex(state.tables[0])} {table_hex(state.tables[1])} {snapshot}")
        return items

    for epoch in range(args.epochs):
        if epoch > 0:
            steps.append("R")
            state.reset()
        # The boundary of frame k + 1 falls inside the items of frame k, and two more close the
        # run so that the last frames' results are applied.
        items = boundary(0, True)
        for number in range(1, args.frames + 2):
            cut = int(rng.integers(0, len(items) + 1))
            if number >= args.frames:
                cut = len(items)
            steps.extend(items[:cut])
            following = boundary(number, number < args.frames)
            steps.extend(items[cut:])
            items = following if number < args.frames else []

    with open(os.path.join(args.out, "steps.txt"), "w") as handle:
        handle.write("\n".join(steps) + "\n")
    boundaries = sum(1 for s in steps if s.startswith("B "))
    if args.ue and not (state.counts.get("ue held") and state.counts.get("ue held saturated")):
        raise SystemExit(f"model: no AUTO entry held by a flagged channel: {state.counts}")
    print(f"model: {boundaries} boundaries, {len(steps)} steps, boundaries by outcome {outcomes}, "
          f"results by outcome {state.counts}")


if __name__ == "__main__":
    main()
