#!/usr/bin/env python3
"""Step script and expected auto windows for the zoom tracks, from the Zoom tracks section."""
import argparse
import os

import numpy as np

NUM_CHANNELS = 64
NUM_WINDOWS = 2
SEGMENT_BINS = 512
TICK_MAX = (1 << 14) - 1
DISTANCE_MAX = (1 << 20) - 1
OFFSET_MIN, OFFSET_MAX = -(1 << 15), (1 << 15) - 1
ITEM_ECHO, ITEM_CHANNEL_END, ITEM_FRAME_END = 0, 1, 2


class Tracks:
    """Applied tracks and the staged updates of each buffer."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.valid = [[False] * NUM_WINDOWS for _ in range(NUM_CHANNELS)]
        self.centre = [[0] * NUM_WINDOWS for _ in range(NUM_CHANNELS)]
        self.miss = [[0] * NUM_WINDOWS for _ in range(NUM_CHANNELS)]
        self.staged = [dict() for _ in range(2)]

    def stage_frame(self, buffer, frame_windows, channels, flagged):
        """channels: per channel (windowed, echoes as (window, distance, position)), strongest
        first. A channel flagged by an uncorrectable error stages nothing."""
        staged = {}
        for channel, (windowed, echoes) in enumerate(channels):
            if flagged[channel]:
                continue
            if not windowed:
                if echoes:
                    for w in range(NUM_WINDOWS):
                        if w < len(echoes):
                            staged[(channel, w)] = ("set", True, echoes[w][2])
                        else:
                            staged[(channel, w)] = ("set", False, 0)
                continue
            for w in range(NUM_WINDOWS):
                if not frame_windows[channel][w]:
                    continue
                hits = [position for window, _, position in echoes if window == w]
                if hits:
                    staged[(channel, w)] = ("set", True, hits[0])
                else:
                    staged[(channel, w)] = ("miss",)
        self.staged[buffer] = staged

    def apply(self, buffer, miss_limit):
        for (channel, w), op in self.staged[buffer].items():
            if op[0] == "set":
                self.valid[channel][w] = op[1]
                if op[1]:
                    self.centre[channel][w] = op[2]
                self.miss[channel][w] = 0
            elif self.valid[channel][w]:
                if self.miss[channel][w] + 1 > miss_limit:
                    self.valid[channel][w] = False
                else:
                    self.miss[channel][w] += 1
        self.staged[buffer] = {}

    def windows(self, zoom_shift, range_end):
        half = 256 << zoom_shift
        last = max(0, range_end - (512 << zoom_shift))
        values = []
        for channel in range(NUM_CHANNELS):
            for w in range(NUM_WINDOWS):
                start = min(max(self.centre[channel][w] - half, 0), last)
                values.append((int(self.valid[channel][w]) << 14) | start)
        return values


def window_bits(frame_windows):
    bits = 0
    for channel in range(NUM_CHANNELS):
        for w in range(NUM_WINDOWS):
            if frame_windows[channel][w]:
                bits |= 1 << (channel * NUM_WINDOWS + w)
    return f"{bits:032x}"


def echo_point(raw, offset):
    """Reported distance and track position of an echo whose distance before the zero offset
    and the clamp is raw, both in 1/64 tick."""
    distance = max(0, min(DISTANCE_MAX, raw + offset))
    position = max(0, min(TICK_MAX, raw // 64))
    return distance, position


def make_frame(rng, tracks, kind, offsets, ue_rng, stats):
    """Window validity at the boundary, the channels' echoes and their UE flags."""
    if kind == "coarse":
        frame_windows = [[False] * NUM_WINDOWS for _ in range(NUM_CHANNELS)]
    elif kind == "auto":
        frame_windows = [list(row) for row in tracks.valid]
    else:
        frame_windows = [[bool(rng.random() < 0.5) for _ in range(NUM_WINDOWS)]
                         for _ in range(NUM_CHANNELS)]
    channels = []
    for channel in range(NUM_CHANNELS):
        windowed = any(frame_windows[channel])
        count = int(rng.choice([0, 0, 1, 2, 3, 4]))
        echoes = []
        for _ in range(count):
            if windowed:
                valid = [w for w in range(NUM_WINDOWS) if frame_windows[channel][w]]
                window = int(rng.choice(valid))
            else:
                window = 0
            # Centres next to the lower clamp of every zoom shift are included, and raw
            # distances beyond both ends of the position range. A windowed echo mostly sits
            # near its track, as a target that holds still.
            edge = ((256 << int(rng.integers(0, 4))) + int(rng.integers(-1, 2))) * 64
            raw = int(rng.choice([int(rng.integers(0, 1 << 20)), 0, (1 << 20) - 1,
                                  int(rng.integers(0, 4096)), edge,
                                  -int(rng.integers(1, 1 << 16)),
                                  int(rng.integers(1 << 20, 1 << 22))]))
            if windowed and tracks.valid[channel][window] and rng.random() < 0.5:
                raw = tracks.centre[channel][window] * 64 + int(rng.integers(-600, 600))
            echoes.append((window, *echo_point(raw, offsets[channel])))
        channels.append((windowed, echoes))
    # A flagged channel reports no echoes. Its echoes are drawn all the same, so that the frames
    # stay as they are without --ue.
    flagged = [False] * NUM_CHANNELS
    if ue_rng is not None:
        for channel, (windowed, echoes) in enumerate(channels):
            if ue_rng.random() < 0.2:
                flagged[channel] = True
                if windowed and any(tracks.valid[channel][w] and frame_windows[channel][w]
                                    for w in range(NUM_WINDOWS)):
                    stats["held_misses"] += 1
                if not windowed and echoes:
                    stats["held_replacements"] += 1
                channels[channel] = (windowed, [])
    return frame_windows, channels, flagged


def frame_items(buffer, channels, flagged):
    items = []
    for channel, (windowed, echoes) in enumerate(channels):
        for echo, (window, distance, position) in enumerate(echoes):
            items.append(f"P {ITEM_ECHO} {buffer} {channel:x} {echo} {distance:x} {position:x} "
                         f"{int(windowed)} {window} {len(echoes)} 0")
        items.append(f"P {ITEM_CHANNEL_END} {buffer} {channel:x} 0 0 0 {int(windowed)} 0 "
                     f"{len(echoes)} {int(flagged[channel])}")
    items.append(f"P {ITEM_FRAME_END} {buffer} {NUM_CHANNELS - 1:x} 0 0 0 0 0 0 0")
    return items


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=40)
    parser.add_argument("--out", required=True)
    parser.add_argument("--offset", type=int, action="append",
                        help="zero offset in 1/64 tick, given to the channels in turn "
                             "(random per channel when absent)")
    parser.add_argument("--ue", action="store_true",
                        help="flag some channels of each frame by an uncorrectable error")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    if args.offset:
        if not all(OFFSET_MIN <= o <= OFFSET_MAX for o in args.offset):
            raise SystemExit("model: offset outside the 16-bit field")
        offsets = [args.offset[c % len(args.offset)] for c in range(NUM_CHANNELS)]
    else:
        offsets = [int(o) for o in rng.integers(OFFSET_MIN, OFFSET_MAX + 1, NUM_CHANNELS)]

    ue_rng = np.random.default_rng(args.seed + 1) if args.ue else None
    stats = {"held_misses": 0, "held_replacements": 0}
    tracks = Tracks()
    steps = []
    profile = {"zoom_shift": 0, "range_end": 1 << 14}

    def check():
        values = tracks.windows(profile["zoom_shift"], profile["range_end"])
        steps.append("C " + " ".join(f"{v:x}" for v in values))

    def set_profile():
        profile["zoom_shift"] = int(rng.integers(0, 4))
        profile["range_end"] = int(rng.choice([1 << 14, int(rng.integers(0, 1 << 14)),
                                               int(rng.integers(0, 3000))]))
        valid = [(c, w) for c in range(NUM_CHANNELS) for w in range(NUM_WINDOWS)
                 if tracks.valid[c][w]]
        if valid and rng.random() < 0.6:
            # Put the upper clamp one tick either side of a valid track's start.
            channel, w = valid[int(rng.integers(0, len(valid)))]
            shift = profile["zoom_shift"]
            start = tracks.centre[channel][w] - (256 << shift)
            end = start + (512 << shift) + int(rng.integers(-1, 2))
            if 0 <= end < (1 << 15):
                profile["range_end"] = end
        steps.append(f"N {profile['zoom_shift']} {profile['range_end']:x}")
        check()

    # The first frames acquire, later ones re-centre and miss, and a coarse frame in between
    # re-acquires. A reset lands in the middle of one frame's items.
    kinds = ["coarse", "coarse"] + ["auto"] * 6 + ["coarse"] + ["auto"] * 4 + ["manual"]
    kinds += [str(rng.choice(["coarse", "auto", "auto", "manual"]))
              for _ in range(max(0, args.frames - len(kinds)))]
    reset_frame = len(kinds) // 2
    limits = {}
    check()

    def boundary(number, kind, sent=True):
        """Apply the staged updates of the frame two back, then start a frame on its buffer."""
        buffer = number % 2
        if buffer in limits:
            tracks.apply(buffer, limits[buffer])
        limit = int(rng.choice([0, 1, 2, 15, int(rng.integers(0, 16))]))
        limits[buffer] = limit
        frame_windows, channels, flagged = make_frame(rng, tracks, kind, offsets, ue_rng, stats)
        steps.append(f"B {buffer} {limit:x} {window_bits(frame_windows)}")
        steps.append("W " + " ".join(f"{v:x}" for v in tracks.windows(profile["zoom_shift"],
                                                                      profile["range_end"])))
        if not sent:
            channels = [(False, [])] * NUM_CHANNELS
            flagged = [False] * NUM_CHANNELS
        tracks.stage_frame(buffer, frame_windows, channels, flagged)
        return frame_items(buffer, channels, flagged) if sent else []

    def send(items, reset_at):
        """Send items with checks and profile changes between them; False if a reset cut them."""
        for position, item in enumerate(items):
            steps.append(item)
            if rng.random() < 0.05:
                check()
            if rng.random() < 0.01:
                set_profile()
            if position == reset_at:
                steps.append("R")
                tracks.reset()
                limits.clear()
                check()
                return False
        return True

    # The boundary of frame k + 1 falls somewhere inside the items of frame k, since frame k is
    # processed while frame k + 1 accumulates. A reset lands in the middle of one frame's items
    # and drops the rest, so the next frame is frame 0 on buffer 0 again.
    number = 0
    items = []
    for index, kind in enumerate(kinds):
        cut = int(rng.integers(0, len(items) + 1))
        reset_at = len(items) // 2 if index == reset_frame else -1
        if not send(items[:cut], reset_at):
            number = 0
            reset_at = -1
            cut = len(items)
        following = boundary(number, kind)
        number += 1
        if not send(items[cut:], reset_at - cut if reset_at >= cut else -1):
            number = 0
            following = []
        check()
        items = following
    send(items, -1)
    check()
    # Two more boundaries apply the last two frames, whose items were all sent.
    for _ in range(2):
        boundary(number, "coarse", sent=False)
        number += 1
        check()
    for _ in range(6):
        set_profile()

    with open(os.path.join(args.out, "steps.txt"), "w") as handle:
        handle.write("\n".join(steps) + "\n")
    checks = sum(1 for s in steps if s.startswith("C "))
    if args.ue:
        if not stats["held_misses"] or not stats["held_replacements"]:
            raise SystemExit(f"model: flagged channels hold no track: {stats}")
        print(f"model: flagged channels held {stats['held_misses']} windowed channels with a "
              f"valid track and {stats['held_replacements']} coarse channels with echoes")
    print(f"model: {len(kinds)} frames, {len(steps)} steps, {checks} window checks")


if __name__ == "__main__":
    main()
