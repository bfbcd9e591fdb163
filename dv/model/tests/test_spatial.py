import math
from dataclasses import replace

import numpy as np
import pytest
from scipy.ndimage import correlate

from lrp_model import regmap as rm
from lrp_model.estimator import compare_channels
from lrp_model.fixed import VALUE_MAX
from lrp_model.gen import Scene, base_profile, seed_of
from lrp_model.ingress import accumulate, classify
from lrp_model.process import (NUM_BINS, NUM_CHANNELS, ChannelValues, Snapshot, filtered_channels, frame_stage,
                               gate_level, grid_neighbours, offset_ticks, process_frame, spatial_filter)
from lrp_model.records import point_record

KERNEL = [1, 2, 3, 2, 1]
GAUSSIAN = (4, 2, 1)  # 1/4, 1/8, 1/16
SUM = (16, 16, 16)
IDENTITY = (16, 0, 0)
FALSE_ECHO_TICKS = 32


def spatial_profile(weights=GAUSSIAN, gate=0, **fields):
    """A filtered profile; 24 shots cover the filter's processing time at COLS = 8."""
    centre, edge, corner = weights
    return base_profile(**{"shots": 24, "spatial": 1, "spatial_gate": gate, "weight_centre": centre,
                           "weight_edge": edge, "weight_corner": corner, **fields})


def snapshot_of(profile, cols=8, offsets=(0,) * 64, windows=None, taps=KERNEL):
    zoom = windows is not None
    return Snapshot(cfg_id=1, profile=profile, zoom=zoom, profile_b=False, frame_number=0, dump=False, taps=taps,
                    centre=len(taps) // 2, offsets=tuple(offsets),
                    windows=windows if zoom else (((0, 0), (0, 0)),) * 64, cols=cols)


def stage_of(values, ambients=None, saturated=None, clamped=None):
    ambients = ambients if ambients is not None else [1 << 16] * NUM_CHANNELS
    return [ChannelValues(values=np.asarray(values[c], dtype=np.int64), ambient=int(ambients[c]),
                          variance=int(ambients[c]), saturated=bool(saturated and saturated[c]),
                          clamped=bool(clamped and clamped[c])) for c in range(NUM_CHANNELS)]


def shot_list(scene, profile, rng, count):
    shots = []
    for _ in range(count):
        start, events = scene.shot(rng, profile)
        shots.append({"missed": False, "start_time": start, "events": [(0, c, t) for c, t in events]})
    return shots


# REGISTER FIELDS
def test_profile_words_round_trip():
    profile = spatial_profile(weights=(0x12, 0x34, 0x56), gate=0xAB)
    words = profile.words()
    assert words[rm.SPATIAL] == 0xAB01
    assert words[rm.WEIGHTS] == 0x563412
    assert rm.Profile.from_words(words) == profile
    assert rm.PROFILE_MASKS[rm.SPATIAL] == 0xFF01 and rm.PROFILE_MASKS[rm.WEIGHTS] == 0xFFFFFF
    assert base_profile().words()[rm.SPATIAL] == 0 and base_profile().words()[rm.WEIGHTS] == 0


def test_register_map_and_mode_cols():
    shadow = rm.Shadow()
    for base in (rm.PROFILE_A, rm.PROFILE_B):
        assert not shadow.access_error(base + rm.SPATIAL, 0)
        assert not shadow.access_error(base + rm.WEIGHTS, 0)
    assert shadow.access_error(rm.RUN_PROFILE + rm.SPATIAL, 0)
    assert shadow.access_error(rm.RUN_PROFILE + rm.WEIGHTS, 0)
    assert shadow.access_error(rm.RUN_PROFILE + rm.ADAPT, 0)
    shadow.write(rm.MODE, 0xFF)
    assert shadow.read_static(rm.MODE) == 0x33
    bank = shadow.bank()
    assert (bank.mode, bank.cols) == (3, 3)
    assert [rm.cols_of(field) for field in range(4)] == [8, 1, 2, 4]
    assert all(rm.cols_field(rm.cols_of(field)) == field for field in range(4))


def bank_of(profile_a, profile_b=None, mode=0, cols=8):
    bank = rm.Bank(mode=mode, cols=rm.cols_field(cols), profile_a=profile_a, profile_b=profile_b or base_profile())
    bank.kernel_meta = ((5, 2),) * 4
    return bank


def test_zero_weights_refused():
    assert rm.validate(bank_of(spatial_profile(weights=(0, 0, 0)))) == (rm.SPATIAL_WEIGHTS, 0)
    for weights in ((1, 0, 0), (0, 1, 0), (0, 0, 1)):
        assert rm.validate(bank_of(spatial_profile(weights=weights))) == (rm.REASON_NONE, 0)
    # weights without SPATIAL are never judged
    assert rm.validate(bank_of(base_profile())) == (rm.REASON_NONE, 0)
    # profile B only in INTERLEAVE, and after every code of profile A
    assert rm.validate(bank_of(base_profile(), spatial_profile(weights=(0, 0, 0)))) == (rm.REASON_NONE, 0)
    assert rm.validate(bank_of(base_profile(shots=24), spatial_profile(weights=(0, 0, 0)), mode=2)) == \
        (rm.SPATIAL_WEIGHTS, 1)
    assert rm.validate(bank_of(spatial_profile(weights=(0, 0, 0), fine_pileup=1, fine_dead_time=0))) == \
        (rm.FINE_DEAD_TIME, 0)


@pytest.mark.parametrize("cols", [1, 2, 4, 8])
def test_frame_short_processing_time(cols):
    processing = 17000 + (cols + 1) * 256
    # 20 shots without dither: the shortest period that is accepted
    shortest = -(-processing // 20)
    plain = base_profile(shots=20, dither_enable=0, period_cyc=shortest - 1)
    filtered = spatial_profile(shots=20, dither_enable=0, period_cyc=shortest)
    assert rm.processing_cycles(bank_of(filtered, cols=cols), filtered) == processing
    assert rm.validate(bank_of(filtered, cols=cols)) == (rm.REASON_NONE, 0)
    assert rm.validate(bank_of(replace(filtered, period_cyc=shortest - 1), cols=cols)) == (rm.FRAME_SHORT, 0)
    # SPATIAL clear keeps 17,000 cycles, whatever COLS says
    assert rm.validate(bank_of(plain, cols=cols)) == (rm.REASON_NONE, 0)
    assert rm.validate(bank_of(replace(plain, period_cyc=849), cols=cols)) == (rm.FRAME_SHORT, 0)
    # in INTERLEAVE a filtered profile lengthens the other one too
    assert rm.validate(bank_of(filtered, plain, mode=2, cols=cols)) == (rm.FRAME_SHORT, 1)
    assert rm.validate(bank_of(plain, filtered, mode=2, cols=cols)) == (rm.FRAME_SHORT, 0)
    assert rm.validate(bank_of(plain, filtered, mode=0, cols=cols)) == (rm.REASON_NONE, 0)


def test_program_profile_keeps_old_scripts():
    from lrp_model.gen import CaseBuilder
    case = CaseBuilder("spatial_words", "spatial_words")
    case.program_profile(base_profile())
    assert len(case.ops) == 12
    case.program_profile(spatial_profile(), "B")
    assert len(case.ops) == 26
    case.program_profile(base_profile(), "B")
    assert len(case.ops) == 40
    assert case.shadow.profile(rm.PROFILE_B) == base_profile()
    case.program_mode(2, cols=4)
    assert case.ops[-1] == "W 02c 00000032"


# INGRESS ALIGNMENT
def test_offset_ticks_rounding():
    cases = {0: 0, 31: 0, 32: 1, 95: 1, 96: 2, -32: 0, -33: -1, -96: -1, -97: -2, 32767: 512, -32768: -512}
    for offset, ticks in cases.items():
        assert offset_ticks(offset) == ticks == math.floor(offset / 64 + 0.5)


def test_alignment_moves_coarse_bins():
    profile = spatial_profile(gate_start=100, gate_end=8000, range_end=8192, bin_shift=3)
    offsets = [0] * 64
    offsets[1] = 5 * 64
    offsets[2] = -3 * 64 - 20
    offsets[3] = 300 * 64
    offsets[4] = -300 * 64
    snapshot = snapshot_of(profile, offsets=offsets)
    start = 10
    # the gate tests the raw delay d, the bin takes d' = d + o_t
    assert classify(start + 100, start, 1, snapshot) == 105 >> 3
    assert classify(start + 99, start, 1, snapshot) == "gated"
    assert classify(start + 7999, start, 1, snapshot) == 8004 >> 3
    assert classify(start + 8000, start, 1, snapshot) == "gated"
    assert classify(start + 100, start, 2, snapshot) == 97 >> 3
    # d' at or past range_end, or negative, is gated
    assert classify(start + 7891, start, 3, snapshot) == 8191 >> 3
    assert classify(start + 7892, start, 3, snapshot) == "gated"
    assert classify(start + 299, start, 4, snapshot) == "gated"
    assert classify(start + 300, start, 4, snapshot) == 0
    # SPATIAL clear leaves the bins raw
    plain = snapshot_of(replace(profile, spatial=0), offsets=offsets)
    assert classify(start + 7892, start, 3, plain) == 7892 >> 3
    # a windowed channel of a SPATIAL zoom frame is never aligned
    windows = (((1, 1000), (0, 0)),) * 64
    zoom = snapshot_of(replace(profile, zoom=1, zoom_shift=1), offsets=offsets, windows=windows)
    assert classify(start + 1000, start, 3, zoom) == 0


def test_alignment_counts_and_dump():
    profile = spatial_profile(gate_start=0, gate_end=8192, range_end=8192, bin_shift=3)
    offsets = [0] * 64
    offsets[3] = 300 * 64
    snapshot = snapshot_of(profile, offsets=offsets)
    shot = {"missed": False, "start_time": 0,
            "events": [(0, 3, 7891), (0, 3, 7892), (0, 3, 8000), (0, 5, 8000), (0, 3, 0)]}
    counts = accumulate([shot], snapshot)
    assert counts.gated == 2 and counts.accepted == 3
    hist, _, _ = counts.histogram()
    # the histogram, and so the dump, holds the aligned bins
    assert hist[3, 8191 >> 3] == 1 and hist[3, 300 >> 3] == 1 and hist[5, 1000] == 1


# FILTER ARITHMETIC
def grid_of(values, cols):
    values = np.asarray(values, dtype=np.float64)
    return values.reshape((NUM_CHANNELS // cols, cols) + values.shape[1:])


@pytest.mark.parametrize("cols", [1, 2, 4, 8])
@pytest.mark.parametrize("weights", [GAUSSIAN, (16, 16, 16), (7, 0, 29), (255, 255, 255)])
def test_filter_against_ndimage_correlate(cols, weights):
    rng = np.random.default_rng(seed_of(f"spatial_correlate_{cols}_{weights}"))
    mask = (1 << 64) - 1
    for channel in rng.choice(64, size=6, replace=False):
        mask &= ~(1 << int(channel))
    windowed = rng.choice(64, size=5, replace=False)
    windows = tuple(((1, 2000), (0, 0)) if c in windowed else ((0, 0), (0, 0)) for c in range(64))
    profile = spatial_profile(weights=weights, channel_mask=mask, zoom=1, zoom_shift=1)
    snapshot = snapshot_of(profile, cols=cols, windows=windows)
    values = rng.integers(0, 1 << 20, size=(NUM_CHANNELS, NUM_BINS))
    stage = stage_of(values)
    filtered = spatial_filter(stage, snapshot)
    present = np.array(filtered_channels(snapshot), dtype=np.float64)

    centre, edge, corner = weights
    kernel = np.array([[corner, edge, corner], [edge, centre, edge], [corner, edge, corner]], dtype=np.float64)
    around = kernel.copy()
    around[1, 1] = 0
    x = grid_of(values, cols)
    m = grid_of(present, cols)
    # absent neighbours give their weight to the centre
    weighted = correlate(x * m[..., None], kernel[..., None], mode="constant", cval=0.0)
    missing = around.sum() - correlate(m, around, mode="constant", cval=0.0)
    expected = ((weighted + x * missing[..., None]) / 16).reshape(NUM_CHANNELS, NUM_BINS)
    for channel in range(NUM_CHANNELS):
        out = filtered[channel].values
        if present[channel]:
            assert np.max(np.abs(out - np.minimum(expected[channel], VALUE_MAX))) <= 0.5
        else:
            assert out is stage[channel].values
    assert sum(present) == 64 - 6 - sum(1 for c in windowed if mask >> int(c) & 1)


@pytest.mark.parametrize("cols", [1, 2, 4, 8])
def test_grid_geometry(cols):
    rows = 64 // cols
    for channel in range(64):
        found = dict(grid_neighbours(channel, cols))
        row, column = divmod(channel, cols)
        inside_rows = sum(1 for r in (row - 1, row + 1) if 0 <= r < rows)
        inside_cols = sum(1 for k in (column - 1, column + 1) if 0 <= k < cols)
        assert sum(found.values()) == inside_rows + inside_cols
        assert len(found) - sum(found.values()) == inside_rows * inside_cols
    if cols == 1:
        assert dict(grid_neighbours(0, 1)) == {1: True}
        assert dict(grid_neighbours(5, 1)) == {4: True, 6: True}


@pytest.mark.parametrize("cols", [1, 2, 4, 8])
@pytest.mark.parametrize("weights", [GAUSSIAN, SUM, (3, 5, 0)])
def test_flat_field_keeps_level(cols, weights):
    level = 1000 << 8
    mask = (1 << 64) - 1 & ~(1 << 9) & ~(1 << 42)
    profile = spatial_profile(weights=weights, channel_mask=mask, gate=40)
    snapshot = snapshot_of(profile, cols=cols)
    ambient = 3 << 16
    stage = stage_of(np.full((NUM_CHANNELS, NUM_BINS), level), [ambient] * NUM_CHANNELS)
    filtered = spatial_filter(stage, snapshot)
    total = sum(weights[0:1]) + 4 * weights[1] + 4 * weights[2]
    for channel in range(64):
        if channel in (9, 42):
            continue
        # corners, edges and the channels beside the disabled ones alike
        assert np.all(filtered[channel].values == (level * total + 8) >> 4)
        assert filtered[channel].ambient == (ambient * total) >> 4


def test_identity_weights_equal_spatial_clear():
    rng = np.random.default_rng(seed_of("spatial_identity"))
    hist = rng.poisson(0.2, size=(NUM_CHANNELS, NUM_BINS))
    hist[:, 300:303] += rng.integers(2, 6, size=(NUM_CHANNELS, 3))
    saturated = np.zeros(64, dtype=bool)
    saturated[10] = True  # a saturated neighbour with weight 0 must not flag channel 11
    profile = base_profile(pileup_enable=1, dead_time=4, threshold_k=48, shots=21)
    hist[20, 0] = 30  # pile-up clamp on channel 20 only
    plain = snapshot_of(profile)
    identity = snapshot_of(spatial_profile(weights=IDENTITY, gate=64, pileup_enable=1, dead_time=4, threshold_k=48,
                                           shots=21))
    oow = np.zeros(64, dtype=np.int64)
    before = frame_stage(hist, plain, 21, oow, saturated)
    after = frame_stage(hist, identity, 21, oow, saturated)
    for channel in range(64):
        assert np.array_equal(before[channel].values, after[channel].values)
        assert before[channel].ambient == after[channel].ambient == after[channel].variance
        assert (before[channel].saturated, before[channel].clamped) == \
            (after[channel].saturated, after[channel].clamped)
    assert after[20].clamped and not after[21].clamped and after[10].saturated and not after[11].saturated
    records_before = [point_record(e, 1) for e in process_frame(hist, plain, 21, oow, saturated)]
    records_after = [point_record(e, 1) for e in process_frame(hist, identity, 21, oow, saturated)]
    assert records_before and records_before == records_after


def test_gate_rule_exact_edge():
    profile = spatial_profile(weights=(16, 16, 16), gate=16)  # g = 1
    snapshot = snapshot_of(profile)
    ambient = 4 << 16  # sqrt 2, so G = 2 counts = 512
    assert gate_level(profile, ambient) == 512
    assert gate_level(profile, 1) == 256  # sqrt of max(a, 1)
    assert gate_level(replace(profile, spatial_gate=0x25), 5 << 16) == \
        (0x25 * math.isqrt(5 << 32)) >> 12
    values = np.zeros((NUM_CHANNELS, NUM_BINS), dtype=np.int64)
    values[9, :] = 100  # channel 9 of the 8 x 8 grid: eight present neighbours
    values[1, 0] = 2 * 100 + 512  # edge neighbour at 2x + G: kept
    values[1, 1] = 2 * 100 + 513  # one past: gated
    values[0, 2] = 10 ** 6  # corner neighbour far above: gated
    stage = stage_of(values, [ambient] * NUM_CHANNELS)
    out = spatial_filter(stage, snapshot)[9].values
    assert out[0] == (16 * 100 + 16 * 712 + 8) >> 4
    # the gated neighbour's weight goes to the centre at that bin only
    assert out[1] == (32 * 100 + 8) >> 4
    assert out[2] == (32 * 100 + 8) >> 4
    assert out[3] == 100
    # g = 0 turns the gate off
    ungated = spatial_filter(stage, snapshot_of(replace(profile, spatial_gate=0)))[9].values
    assert ungated[1] == (16 * 100 + 16 * 713 + 8) >> 4
    assert ungated[2] == (16 * 100 + 16 * 10 ** 6 + 8) >> 4


def test_levels_flags_and_clamp():
    profile = spatial_profile(weights=(5, 3, 0), channel_mask=(1 << 64) - 1 & ~(1 << 1))
    snapshot = snapshot_of(profile)
    ambients = [(c + 1) << 14 for c in range(64)]
    values = np.zeros((NUM_CHANNELS, NUM_BINS), dtype=np.int64)
    values[0, 7] = (1 << 26) - 1
    values[8, 7] = (1 << 26) - 1
    saturated = [False] * 64
    clamped = [False] * 64
    saturated[9] = True  # corner of channel 0
    clamped[8] = True  # edge of channel 0
    stage = stage_of(values, ambients, saturated, clamped)
    out = spatial_filter(stage, snapshot)
    # channel 0 keeps neighbours 8 (edge) and 9 (corner); channel 1 is disabled, so absent
    centre = 5 + 3 * 3 + 0 * 3
    assert out[0].ambient == (centre * ambients[0] + 3 * ambients[8] + 0 * ambients[9]) >> 4
    assert out[0].variance == (centre ** 2 * ambients[0] + 9 * ambients[8]) >> 8
    assert (centre + 3) * ((1 << 26) - 1) + 8 >> 4 > (1 << 26) - 1
    assert out[0].values[7] == (1 << 26) - 1
    assert out[0].saturated  # from the clamp
    assert out[0].clamped  # from channel 8
    assert not out[18].saturated  # channel 9 is a corner of 18, with weight 0
    assert out[17].saturated  # and an edge of 17
    assert out[16].clamped and out[9].clamped
    assert out[1] is stage[1] and out[1].variance == out[1].ambient
    # a large ambient level saturates at 2^34 - 1
    big = stage_of(values, [(1 << 34) - 1] * 64)
    wide = spatial_filter(big, snapshot_of(spatial_profile(weights=SUM)))
    assert wide[20].ambient == wide[20].variance == (1 << 34) - 1


def test_aligned_distance_and_track():
    profile = spatial_profile(weights=IDENTITY, threshold_k=0, bin_shift=3)
    offsets = [0] * 64
    offsets[5] = 300 * 64 + 40  # o_t = 301, remainder -24
    offsets[6] = -32768
    snapshot = snapshot_of(profile, offsets=offsets, taps=[1])
    hist = np.zeros((NUM_CHANNELS, NUM_BINS), dtype=np.int64)
    hist[5, 100] = 8
    hist[6, 2] = 8
    echoes = {e.channel: e for e in process_frame(hist, snapshot, 21, np.zeros(64), np.zeros(64, dtype=bool))}
    raw = (100 * 64 + 32) << 3
    assert echoes[5].distance == raw + offsets[5] - (301 << 6)
    assert echoes[5].track == (raw >> 6) - 301
    raw = (2 * 64 + 32) << 3
    assert echoes[6].distance == raw + 32768 - 32768
    assert echoes[6].track == (raw >> 6) + 512


# ESTIMATOR
def wall_scene(rng, photons, offsets, delay=3000.0, ambient=0.0006, channels=range(64)):
    targets = {c: [(delay - offsets[c] / 64, photons)] for c in channels}
    return Scene(ambient=ambient, targets=targets, sigma_ticks=6.0)


def test_estimator_follows_the_filter(figure):
    rng = np.random.default_rng(seed_of("spatial_estimator_walls"))
    offsets = [int(v) for v in rng.integers(-400, 400, size=64)]
    profile = spatial_profile(weights=GAUSSIAN, gate=32, threshold_k=64, shots=21, bin_shift=3, nms_radius=2,
                              centroid=0)
    errors = []
    matched = fixed_only = float_only = 0
    for frame in range(4):
        frame_profile = replace(profile, centroid=frame % 2)
        snapshot = snapshot_of(frame_profile, cols=(8, 4, 2, 1)[frame], offsets=offsets)
        targets = {c: [(1500.0 + 37 * c - offsets[c] / 64, 1.5), (5200.0 - offsets[c] / 64, 0.6)] for c in range(64)}
        scene = Scene(ambient=0.0006, targets=targets, sigma_ticks=6.0)
        counts = accumulate(shot_list(scene, frame_profile, rng, 21), snapshot)
        hist, _, saturated = counts.histogram()
        echoes = process_frame(hist, snapshot, 21, counts.oow_channel, saturated)
        fixed = [(e.channel, e.bin, e.distance) for e in echoes]
        for channel_errors, hits, only_fixed, only_float in compare_channels(hist, snapshot, 21, counts.oow_channel,
                                                                             fixed):
            errors += channel_errors
            matched += hits
            fixed_only += only_fixed
            float_only += only_float
    p999 = float(np.percentile(errors, 99.9))
    agreement = matched / (matched + fixed_only + float_only)
    figure(f"spatial estimator: {matched} peaks, p99.9 {p999:.5f} bin, agreement {agreement:.4f}")
    assert matched >= 400
    assert p999 <= 1 / 64
    assert agreement >= 0.99


# BENEFIT FIGURES
def true_echoes(echoes, offsets, delay):
    return sum(1 for e in echoes if abs((e.distance - offsets[e.channel]) / 64 - delay) <= FALSE_ECHO_TICKS)


def test_weak_wall_gains_true_echoes(figure):
    rng = np.random.default_rng(seed_of("spatial_weak_wall"))
    offsets = [int(v) for v in rng.integers(-6 * 64, 6 * 64, size=64)]
    delay = 3000.0
    plain = base_profile(threshold_k=64, shots=21, bin_shift=3)
    filtered = spatial_profile(weights=GAUSSIAN, gate=32, threshold_k=64, shots=21, bin_shift=3)
    found = {"off": 0, "on": 0}
    frames = 4
    for _ in range(frames):
        scene = wall_scene(rng, 0.12, offsets, delay)
        shots = shot_list(scene, plain, rng, 21)
        for key, profile in (("off", plain), ("on", filtered)):
            snapshot = snapshot_of(profile, offsets=offsets)
            counts = accumulate(shots, snapshot)
            hist, _, saturated = counts.histogram()
            echoes = process_frame(hist, snapshot, 21, counts.oow_channel, saturated)
            found[key] += true_echoes(echoes, offsets, delay)
    total = 64 * frames
    figure(f"spatial weak wall, {total} channel frames: true echoes {found['off']} without the filter, "
          f"{found['on']} with the filter (weights 1/4, 1/8, 1/16, g = 2)")
    assert found["on"] > found["off"]


def test_bright_return_false_echoes(figure):
    rng = np.random.default_rng(seed_of("spatial_bright_sign"))
    sign = 27  # row 3, column 3 of the 8 x 8 grid
    base = dict(threshold_k=64, shots=21, bin_shift=3, pileup_enable=0)
    profiles = {"no filter": base_profile(**base),
                "gate off": spatial_profile(weights=GAUSSIAN, gate=0, **base),
                "gate on": spatial_profile(weights=GAUSSIAN, gate=32, **base)}
    false = dict.fromkeys(profiles, 0)
    beside = dict.fromkeys(profiles, 0)
    around = {n for n, _ in grid_neighbours(sign, 8)}
    frames = 8
    for _ in range(frames):
        hist = rng.poisson(0.5, size=(NUM_CHANNELS, NUM_BINS))
        hist[sign] += np.bincount(np.floor(rng.normal(500.5, 1.0, size=2000)).astype(int), minlength=NUM_BINS)
        for key, profile in profiles.items():
            snapshot = snapshot_of(profile)
            echoes = process_frame(hist, snapshot, 21, np.zeros(64), np.zeros(64, dtype=bool))
            sky = [e for e in echoes if e.channel != sign]
            false[key] += len(sky)
            beside[key] += sum(1 for e in sky if e.channel in around and abs(e.bin - 500) <= 4)
    figure(f"spatial bright return of 2,000 counts beside sky at 0.5 counts per bin, {frames} frames: false echoes "
          + ", ".join(f"{key} {false[key]} ({beside[key]} beside the sign)" for key in profiles))
    assert beside["gate off"] >= 8 * frames // 2
    assert false["gate on"] <= false["no filter"]
    assert beside["gate on"] <= beside["no filter"]
