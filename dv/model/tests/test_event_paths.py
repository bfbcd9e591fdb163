import os

import numpy as np
import pytest

from lrp_model.casefiles import CaseError, parse_shots, write_shots
from lrp_model.gen import base_profile
from lrp_model.ingress import (COUNT_MAX, FrameCounts, Ingress, accumulate, classify, count_pre_window,
                               pre_window_spans)
from lrp_model.process import Snapshot


# PER-EVENT REFERENCES
def accumulate_by_event(shots, snapshot):
    """accumulate written as one classify call per event."""
    counts = FrameCounts()
    spans = pre_window_spans(snapshot)
    for shot in shots:
        if shot["missed"]:
            counts.missed += 1
            continue
        slot = shot.get("slot", 0)
        for _, channel, time in shot["events"]:
            count_pre_window(counts, spans, channel, time - shot["start_time"], slot, snapshot)
            outcome = classify(time, shot["start_time"], channel, snapshot, slot)
            if outcome == "gated":
                counts.gated += 1
            elif outcome == "oow":
                counts.out_of_window += 1
                counts.oow_channel[channel] += 1
            else:
                counts.accepted += 1
                counts.raw[channel, outcome] += 1
    return counts


def run_by_input(shots, inputs):
    """Ingress.run as one step per input, with the shots joining and expiring at every input."""
    inputs = sorted(inputs, key=lambda item: (item[0], item[1]))
    for shot in shots:
        shot.update(events=[], start_time=None, missed=False, marker_cycle=None)
    waiting, open_shot, shot_index, stray, unattributed = [], None, 0, [], []
    for cycle, _, kind, a, b in inputs:
        while shot_index < len(shots) and shots[shot_index]["trigger"] < cycle:
            waiting.append(shots[shot_index])
            shot_index += 1
        if open_shot is not None and open_shot["close"] < cycle:
            open_shot = None
        for shot in waiting:
            shot["missed"] |= shot["close"] < cycle
        waiting = [shot for shot in waiting if shot["close"] >= cycle]
        if kind == "M":
            if waiting:
                open_shot = waiting.pop(0)
                open_shot.update(start_time=a, marker_cycle=cycle)
            else:
                stray.append(cycle)
        elif open_shot is None:
            unattributed.append(cycle)
        else:
            open_shot["events"].append((cycle, a, b))
    for shot in waiting + shots[shot_index:]:
        shot["missed"] = True
    return stray, unattributed


# SNAPSHOTS
def random_snapshot(rng, kind):
    closed = int(rng.integers(0, 1 << 62)) & int(rng.integers(0, 1 << 62)) & int(rng.integers(0, 1 << 62))
    fields = dict(channel_mask=((1 << 64) - 1) ^ closed, gate_start=int(rng.integers(0, 200)),
                  gate_end=int(rng.integers(6000, 8193)), range_end=int(rng.integers(6000, 8193)))
    windows = ((((0, 0), (0, 0)),) * 64)
    zoom = False
    if kind == "spatial":
        fields["spatial"] = 1
    if kind in ("zoom", "spatial"):
        fields.update(zoom=1, manual=1, zoom_shift=int(rng.integers(0, 3)), fine_pileup=1,
                      fine_dead_time=int(rng.integers(1, 128)))
        zoom = True
        rows = []
        for channel in range(64):
            # overlapping, invalid and empty windows, and coarse channels among zoom ones
            row = tuple((int(rng.integers(0, 2)), int(rng.integers(0, 7000))) for _ in range(2))
            rows.append(row if channel % 5 else ((0, 0), (0, 0)))
        windows = tuple(rows)
    profile = base_profile(**fields)
    offsets = tuple(int(v) for v in rng.integers(-4000, 4000, size=64))
    shifts = tuple(int(v) for v in rng.choice([0, 0, 0, 1, 2, 3], size=64))
    return Snapshot(cfg_id=1, profile=profile, zoom=zoom, profile_b=False, frame_number=0, dump=False, taps=[1],
                    centre=0, offsets=offsets, windows=windows, shifts=shifts)


def random_shots(rng, count):
    shots = []
    for n in range(count):
        start = int(rng.integers(0, 41))
        size = int(rng.integers(0, 800))
        channels = rng.integers(0, 64, size=size).tolist()
        times = rng.integers(0, 1 << 14, size=size).tolist()
        events = [(0, c, t) for c, t in zip(channels, times)]
        shots.append({"missed": bool(rng.integers(0, 8) == 0), "start_time": start, "slot": n, "events": events})
    return shots


def assert_same_counts(fast, slow):
    assert np.array_equal(fast.raw, slow.raw)
    assert np.array_equal(fast.pre_window, slow.pre_window)
    assert np.array_equal(fast.oow_channel, slow.oow_channel)
    assert (fast.accepted, fast.gated, fast.out_of_window, fast.missed) == \
        (slow.accepted, slow.gated, slow.out_of_window, slow.missed)


# ACCUMULATION
@pytest.mark.parametrize("kind", ["coarse", "zoom", "spatial"])
def test_accumulate_matches_the_event_loop(kind):
    rng = np.random.default_rng(7)
    for _ in range(6):
        snapshot = random_snapshot(rng, kind)
        shots = random_shots(rng, 60)
        fast = accumulate(shots, snapshot)
        slow = accumulate_by_event(shots, snapshot)
        assert_same_counts(fast, slow)
        assert fast.accepted + fast.gated + fast.out_of_window == sum(
            len(shot["events"]) for shot in shots if not shot["missed"])


def test_accumulate_saturates_bins_and_pre_window_counts():
    profile = base_profile(zoom=1, manual=1, zoom_shift=0, fine_pileup=1, fine_dead_time=100)
    windows = tuple(((1, 3000), (1, 5000)) for _ in range(64))
    snapshot = Snapshot(cfg_id=1, profile=profile, zoom=True, profile_b=False, frame_number=0, dump=False,
                        taps=[1], centre=0, offsets=(0,) * 64, windows=windows)
    events = [(0, 5, 2950)] * (COUNT_MAX + 20) + [(0, 5, 3001)] * (COUNT_MAX + 3)
    shots = [{"missed": False, "start_time": 0, "events": events}]
    fast = accumulate(shots, snapshot)
    assert fast.pre_window[5, 0] == COUNT_MAX
    assert fast.raw[5, 1] == COUNT_MAX + 3
    assert fast.histogram()[1] == 3
    assert_same_counts(fast, accumulate_by_event(shots, snapshot))


# ATTRIBUTION
def random_traffic(rng):
    """Shots 40 cycles apart with a close 60 cycles on, and lane traffic with markers that come early,
    late, twice or not at all."""
    shots = [{"trigger": 100 + 40 * n, "close": 160 + 40 * n} for n in range(30)]
    inputs = []
    order = 0
    for shot in shots:
        for _ in range(int(rng.choice([0, 1, 1, 1, 2]))):
            inputs.append((shot["trigger"] + int(rng.integers(-5, 70)), order, "M", int(rng.integers(0, 40)), 0))
            order += 1
        if rng.integers(0, 4) == 0:
            inputs.append((shot["trigger"] + int(rng.integers(0, 60)), -1, "M", 7, 0))
        first = shot["trigger"] + 3
        for j in range(int(rng.integers(0, 200))):
            inputs.append((first + j // 4, order, "E", int(rng.integers(0, 64)), int(rng.integers(0, 9000))))
            order += 1
    for _ in range(20):
        inputs.append((int(rng.integers(0, 1400)), order, "E", 5, 6))
        order += 1
    rng.shuffle(inputs)
    return shots, [tuple(item) for item in inputs]


def test_ingress_matches_the_input_loop():
    rng = np.random.default_rng(5)
    seen = {"missed": 0, "stray": 0, "unattributed": 0}
    for _ in range(20):
        shots, inputs = random_traffic(rng)
        reference = [dict(shot) for shot in shots]
        stray, unattributed = run_by_input(reference, inputs)
        ingress = Ingress()
        ingress.run(shots, inputs)
        assert shots == reference
        assert (ingress.stray, ingress.unattributed) == (stray, unattributed)
        seen["missed"] += sum(shot["missed"] for shot in shots)
        seen["stray"] += len(stray)
        seen["unattributed"] += len(unattributed)
    assert min(seen.values()) > 0, seen


# SHOTS FILE
def test_shots_file_round_trip(tmp_path):
    epochs = {0: {"shots": {(0, 0): {"start_time": 4, "events": [(1, 20), (63, 20), (0, 900)], "close": 382,
                                     "raw": [("E", 3, 2, 30), ("M", 9, 12, 0)]},
                            (0, 1): {"start_time": 0, "events": [], "close": None, "raw": [], "marker": "drop"}},
                  "global": [(5, 1, 2)]},
              2: {"shots": {(1, 0): {"start_time": 7, "events": [(2, 44)], "close": 382, "raw": [], "marker": 6}},
                  "global": []}}
    path = os.path.join(tmp_path, "shots.txt")
    write_shots(path, epochs)
    assert parse_shots(path) == epochs


@pytest.mark.parametrize("text,message", [
    ("S 0 0 4 2\n1 20\n1 2 3\n", "line 3: expected"),
    ("S 0 0 4 2\n1 20\n", "ends inside an S block"),
    ("S 0 0 4 3\n1 20\n7\n", "line 3: expected"),
    ("S 0 0 4 -1\n1 20\n", "ends inside an S block"),
    ("X 1 2 3\n", "line 1: X outside"),
])
def test_shots_file_errors(tmp_path, text, message):
    path = os.path.join(tmp_path, "shots.txt")
    with open(path, "w") as handle:
        handle.write(text)
    with pytest.raises(CaseError, match=message):
        parse_shots(path)


def test_shots_file_comments_and_odd_spacing(tmp_path):
    path = os.path.join(tmp_path, "shots.txt")
    with open(path, "w") as handle:
        handle.write("S 0 0 4 3 382\n1 20\n# note\n\n  2   30 \n-1 5\nG 1 2 3\n")
    book = parse_shots(path)[0]
    assert book["shots"][(0, 0)]["events"] == [(1, 20), (2, 30), (-1, 5)]
    assert book["global"] == [(1, 2, 3)]
