import math
from dataclasses import replace
from fractions import Fraction

import numpy as np
import pytest

from lrp_model import regmap as rm
from lrp_model.dma import StreamTable, check_load, default_staging
from lrp_model.estimator import estimate_channel
from lrp_model.fixed import log2_fixed, round_half_away
from lrp_model.gen import base_profile, seed_of
from lrp_model.ingress import Ingress, classify
from lrp_model.process import (Snapshot, ambient_level, candidates, distance_of, interpolate, pileup_correct,
                               process_channel, threshold)
from lrp_model.records import decode_trailer, point_record, trailer_record
from lrp_model.replay import in_place_choices
from lrp_model.sequencer import Limiter, dither, frame_slots, lfsr_advance


# SEQUENCER
def test_lfsr_first_states():
    # 0xACE1 is odd: shift right and fold in the taps
    assert lfsr_advance(0xACE1) == (0xACE1 >> 1) ^ 0xB400 == 0xE270
    # 0xE270 is even: shift only
    assert lfsr_advance(0xE270) == 0x7138


def test_dither_formula():
    # (0xE270 * 33) >> 16 = 1914000 >> 16 = 29, minus 16
    assert dither(0xE270, 16, 1) == 13
    assert dither(0xE270, 16, 0) == 0
    assert dither(0xFFFF, 16, 1) == 16
    assert dither(0x0001, 16, 1) == -16


def test_slots_use_state_after_each_advance():
    profile = base_profile(shots=3, period_cyc=1000, dither_amplitude=16)
    slots, following, state = frame_slots(100, profile, 0xACE1)
    first = lfsr_advance(0xACE1)
    second = lfsr_advance(first)
    third = lfsr_advance(second)
    assert slots == [100, 1100 + dither(first, 16, 1), 2100 + dither(first, 16, 1) + dither(second, 16, 1)]
    assert following == slots[-1] + 1000 + dither(third, 16, 1)
    assert state == third


def test_limiter_window_and_release():
    assert rm.SAFETY_WINDOW == 333_500
    limiter = Limiter(release_cycle=0, cap=2)
    assert not limiter.permits(333_499)
    assert limiter.permits(333_500)
    limiter.fire(333_500)
    limiter.fire(333_600)
    assert not limiter.permits(333_700)
    # the first shot leaves the window 333,500 cycles after it fired
    assert not limiter.permits(333_500 + 333_499)
    assert limiter.permits(333_500 + 333_500)

    # one slot every 333 cycles: a 1,001-slot gap spans 999,999 ns at 3.0 ns and is refused
    limiter = Limiter(release_cycle=0, cap=1)
    limiter.fire(333_666)
    assert not limiter.permits(333_666 + 1_001 * 333)
    assert limiter.permits(333_666 + 1_002 * 333)
    assert not Limiter(0, cap=0).permits(10 ** 7)


# FIXED POINT
def test_log2_fixed_exact_points():
    one = 1 << 20
    assert list(log2_fixed([1, 2, 4, 32768])) == [0, one, 2 * one, 15 * one]
    # x = 3: e = 1, f = 0x4000, k = 256, r = 0, so L = 2^20 + T[256]
    assert log2_fixed(3) == one + round(one * math.log2(1.5))
    # x = 65535: e = 15, f = 0x7FFF, k = 511, r = 63
    t511 = round(one * math.log2(1 + 511 / 512))
    assert log2_fixed(65535) == 15 * one + t511 + (((one - t511) * 63) >> 6)


def test_log2_fixed_error():
    x = np.arange(1, 65536)
    error = np.abs(log2_fixed(x) / (1 << 20) - np.log2(x))
    assert error.max() < 2e-6


def test_log2_fixed_wide_inputs():
    one = 1 << 20
    # x = 2^24 - 1: e = 23, the 15 bits below the leading one are all ones
    t511 = round(one * math.log2(1 + 511 / 512))
    assert log2_fixed((1 << 24) - 1) == 23 * one + t511 + (((one - t511) * 63) >> 6)
    assert log2_fixed(1 << 23) == 23 * one
    # bits below the 15 under the leading one are dropped
    assert log2_fixed(0x123457) == log2_fixed(0x123456) == log2_fixed(0x91A2B) + one
    with pytest.raises(ValueError):
        log2_fixed(1 << 24)


def test_log2_fixed_of_whole_counts_moves_by_eight():
    x = np.arange(1, 65536)
    assert np.array_equal(log2_fixed(x << 8), log2_fixed(x) + 8 * (1 << 20))


def test_pileup_equals_whole_count_form():
    rng = np.random.default_rng(11)
    for shots, dead_time, rate in ((21, 16, 0.5), (400, 0, 0.02), (9, 4, 3.0)):
        h = rng.poisson(rate, size=1024)
        c, clamped = pileup_correct(h, shots, dead_time)
        prefix = np.concatenate(([0], np.cumsum(h)))[:-1]
        window = prefix if dead_time == 0 else prefix - prefix[np.maximum(0, np.arange(1024) - dead_time)]
        live = np.maximum(shots - window, 1)
        escape = live - h
        expected = np.minimum((shots * (log2_fixed(live) - log2_fixed(np.maximum(escape, 1))) * 45426
                               + (1 << 27)) >> 28, (1 << 26) - 1)
        assert np.array_equal(c, expected)
        assert clamped == bool(np.any(escape < 1))


def test_round_half_away_from_zero():
    assert round_half_away(2.5) == 3
    assert round_half_away(-2.5) == -3
    assert round_half_away(-2.4) == -2


def test_pileup_single_bin():
    # S = 10, h[5] = 5, tau = 0: D' = 10, E = 5, c = (10 * (L(10) - L(5)) * 45426 + 2^27) >> 28
    h = np.zeros(1024, dtype=np.int64)
    h[5] = 5
    c, clamped = pileup_correct(h, 10, 0)
    expected = (10 * (int(log2_fixed(10)) - int(log2_fixed(5))) * 45426 + (1 << 27)) >> 28
    assert c[5] == expected == 1774  # 10 ln 2 = 6.93 counts, 8 fraction bits
    assert not clamped
    # after the bin, W = 5 and no count: c = 0
    assert c[6] == 0


def test_pileup_clamp():
    h = np.zeros(1024, dtype=np.int64)
    h[0] = 12
    _, clamped = pileup_correct(h, 10, 0)
    assert clamped


def test_threshold_example():
    # a = 1 count, taps 1 2 1: B = 4, V = 6, sigma = sqrt(6) = 2.449 (160,529 / 2^16), k = 2.0
    assert threshold(1 << 16, [1, 2, 1], 32) == (4 << 16, 160529, (4 << 16) + ((32 * 160529) >> 4))


def test_night_threshold_follows_float():
    # a = 0.001 count per bin: sixteen fraction bits keep T within 0.1% of the float value
    taps = [1, 2, 3, 2, 1]
    ambient = 66  # 0.001007 counts
    background, sigma, limit = threshold(ambient, taps, 96)
    exact = ambient / 65536 * 9 + 6 * math.sqrt(ambient / 65536 * 19)
    assert abs(limit / 65536 - exact) < 1e-3 * exact
    assert background == 9 * 66


def coarse_snapshot(profile, taps, offset=0):
    return Snapshot(cfg_id=1, profile=profile, zoom=False, profile_b=False, frame_number=0, dump=False,
                    taps=taps, centre=0, offsets=(offset,) * 64, windows=None)


def test_ambient_formats():
    profile = base_profile(ambient_start=0, ambient_length=3)
    c = np.zeros(1024, dtype=np.int64)
    c[0:3] = [1 << 8, 0, 0]  # one count over three bins
    assert ambient_level(c, profile, False, None, 0) == (1 << 16) // 3
    zoom = replace(profile, zoom_shift=2, gate_start=0, gate_end=8192)
    # one window of 2,048 ticks leaves 6,144 out of window: 3 counts give 3 * 4 / 6144 per zoom bin
    assert ambient_level(c, zoom, True, ((1, 0), (0, 0)), 3) == (3 << 18) // 6144
    near = replace(zoom, gate_end=2100)
    c[64:128] = 1 << 8
    c[0:3] = 0
    # U = 52 ticks: the emptiest block of 64 bins gives the level
    assert ambient_level(c, near, True, ((1, 0), (0, 0)), 3) == 0
    c[:512] += 1
    assert ambient_level(c, near, True, ((1, 0), (0, 0)), 3) == 64 << 2


def test_carried_background_and_confidence():
    # a = 0.5 count, single tap 2: B = 1.0, Bc = 256, sigma = sqrt(2) in Q16, k = 0
    profile = base_profile(ambient_start=0, ambient_length=2, threshold_k=0, nms_radius=1)
    h = np.zeros(1024, dtype=np.int64)
    h[0] = 1
    h[500] = 9
    echoes = process_channel(0, h, coarse_snapshot(profile, [2]), 21, 0, False)
    echo = next(e for e in echoes if e.bin == 500)
    sigma = math.isqrt(2 << 32)
    assert echo.intensity == (18 * 256 - 256) >> 8 == 17
    assert echo.confidence == min(255, ((18 * 256 - 256) << 11) // sigma)
    # neighbours 499 and 501 read 0, below Bc, so the centroid weights are the peak alone
    centroid = process_channel(0, h, coarse_snapshot(replace(profile, centroid=1), [2]), 21, 0, False)
    assert next(e for e in centroid if e.bin == 500).delta == 0


def test_track_position_ignores_offset():
    profile = base_profile(bin_shift=3)
    h = np.zeros(1024, dtype=np.int64)
    h[100] = 8
    for offset in (300 * 64, -300 * 64, 32767, -32768):
        echo = process_channel(0, h, coarse_snapshot(replace(profile, threshold_k=0), [1], offset), 21, 0, False)[0]
        raw = (100 * 64 + 32) << 3
        assert echo.distance == raw + offset
        assert echo.track == raw >> 6 == 804
    h[100] = 0
    h[2] = 8
    echo = process_channel(0, h, coarse_snapshot(replace(profile, threshold_k=0), [1], -32768), 21, 0, False)[0]
    assert echo.distance == 0 and echo.track == 20


def test_peak_rules():
    y = np.zeros(1024, dtype=np.int64)
    y[10] = 5
    y[12] = 5  # one bin between
    y[20] = 7
    y[21] = 7  # plateau: the leftmost bin only
    y[0] = 9  # first bin never
    y[1023] = 9  # last bin never
    assert candidates(y, 1, False) == [10, 12, 20]
    assert candidates(y, 2, False) == [10, 20]


def moment(weights):
    return round_half_away(Fraction(64 * sum(j * u for j, u in zip(range(-2, 3), weights)), sum(weights)))


def test_interpolation():
    assert interpolate([0, 10, 20, 15, 0], 0, False) == 11  # round(160 / 15)
    assert interpolate([0, 5, 10, 5, 0], 0, True) == 0
    assert interpolate([0, 0, 10, 10, 10], 0, True) == 64  # centroid is not limited to half a bin
    # a tie on the right leaves the weight two bins left no share
    assert interpolate([6, 0, 10, 10, 10], 0, True) == 64
    # r = 8 and f = 1 share w[2] = 8 as 8 * 8 / 9, where a limit of 16 drops kept all of it (51)
    assert interpolate([0, 2, 10, 9, 8], 0, True) == moment([0, 9 * 2, 9 * 10, 9 * 9, 8 * 8]) == 48
    assert interpolate([10, 2, 10, 9, 8], 0, True) == moment([1 * 10, 9 * 2, 9 * 10, 9 * 9, 8 * 8]) == 42
    # outer weights above the peak weight are capped at it
    assert interpolate([30, 4, 10, 6, 25], 0, True) == moment([4 * 10, 10 * 4, 10 * 10, 10 * 6, 6 * 10])
    # the plateau gives nearly the same result from either bin of the tie
    left = interpolate([4, 8, 10, 10, 7], 0, True)
    right = interpolate([8, 10, 10, 7, 3], 0, True) + 64
    assert abs(left - right) <= 1


def test_centroid_reduced_operands():
    # r = 36,000 and f = 13 lose one bit (18,000 and 6), and the weights, capped at w[0] = 200,000,
    # lose two, so d = 18,006. Unreduced the formula gives 36, and the limits of 16 drops gave 47.
    values = [404000, 168000, 204000, 203987, 304000]
    reduced = [6 * 50000, 18006 * 41000, 18006 * 50000, 18006 * 49996, 18000 * 50000]
    assert interpolate(values, 4000, True) == moment(reduced) == 37


def test_centroid_shares_at_every_shift():
    # Bc = 0 and one tap of 1, so y = h << 8 and no operand is reduced
    profile = base_profile(centroid=1, threshold_k=0)
    h = np.zeros(1024, dtype=np.int64)
    h[498:503] = [30, 20, 40, 39, 36]
    y = [v << 8 for v in (30, 20, 40, 39, 36)]
    rise, fall = y[2] - y[1], y[2] - y[3]
    expected = moment([fall * y[0], (rise + fall) * y[1], (rise + fall) * y[2], (rise + fall) * y[3], rise * y[4]])
    assert expected == 40  # the limits of 16 drops gave 25
    exact = (-2 * y[0] * fall / (rise + fall) - y[1] + y[3] + 2 * y[4] * rise / (rise + fall)) / (
        y[0] * fall / (rise + fall) + y[1] + y[2] + y[3] + y[4] * rise / (rise + fall))
    for shift in (0, 3):
        snapshot = replace(coarse_snapshot(profile, [1]), shifts=(shift,) * 64)
        echo = next(e for e in process_channel(0, h, snapshot, 64, 0, False) if e.bin == 500)
        assert echo.delta == expected
        assert echo.distance == (500 * 64 + expected + 32) << 3
        estimate = next(e for e in estimate_channel(0, h, snapshot, 64, 0) if e[0] == 500)
        assert estimate[1] == pytest.approx(((500 + exact) * 64 + 32) * 8, abs=1e-6)


def test_distance_coarse_and_windowed():
    profile = base_profile(bin_shift=3)
    assert distance_of(100, 11, 2, profile, False, None, -5) == ((98 * 64 + 11 + 32) << 3) - 5
    zoom = replace(profile, zoom_shift=1)
    windows = ((1, 1000), (1, 3000))
    assert distance_of(600, -4, 0, zoom, True, windows, 0) == 3000 * 64 + (((600 - 512) * 64 - 4 + 32) << 1)
    assert distance_of(0, -32, 5, profile, False, None, 0) == 0


# CONFIGURATION
def valid_bank(**profile_fields):
    return rm.Bank(profile_a=base_profile(**profile_fields))


@pytest.mark.parametrize("fields,reason", [
    ({}, rm.REASON_NONE),
    ({"gate_start": 8192}, rm.GATE_RANGE),
    ({"range_end": 8193, "gate_end": 8192}, rm.BINS_MEMORY),
    ({"shots": 20, "dither_enable": 0}, rm.FRAME_SHORT),
    ({"spad_off": 683}, rm.SPAD_LATE),
    ({"tdc_bound": 500}, rm.SLOT_SHORT),
    ({"pileup_enable": 1, "dead_time": 128}, rm.DEAD_TIME),
    ({"shots": 0}, rm.ZERO_SHOTS),
    ({"nms_radius": 5}, rm.FIELD_RANGE),
    ({"ambient_start": 1000, "ambient_length": 25}, rm.FIELD_RANGE),
])
def test_validation_codes(fields, reason):
    bank = valid_bank(**fields)
    bank.kernel_meta = ((3, 1),) * 4
    assert rm.validate(bank) == (reason, 0)


def test_validation_range_end_at_every_shift():
    for shift in range(5):
        bank = valid_bank(bin_shift=shift, range_end=1024 << shift, gate_end=min(8192, 1024 << shift))
        assert rm.validate(bank)[0] == rm.REASON_NONE
        bank = valid_bank(bin_shift=shift, range_end=(1024 << shift) + 1, gate_end=min(8192, 1024 << shift))
        assert rm.validate(bank)[0] == rm.BINS_MEMORY


def test_validation_kernel_and_profile_b():
    bank = valid_bank()
    bank.kernel_meta = ((3, 3),) + ((1, 0),) * 3
    assert rm.validate(bank) == (rm.KERNEL, 0)
    bank = rm.Bank(mode=2, profile_a=base_profile(), profile_b=base_profile(shots=0))
    assert rm.validate(bank) == (rm.ZERO_SHOTS, 1)


def test_config_id_skips_live_ids():
    assert rm.next_config_id(0, 0, set()) == 1
    assert rm.next_config_id(5, 6, {7}) == 8
    assert rm.next_config_id(255, 255, {0}) == 1


def test_shadow_errors_and_cal_increment():
    shadow = rm.Shadow()
    assert shadow.write(rm.ID, 0)
    assert shadow.access_error(rm.CTRL, 1, 0x3)
    assert shadow.write(rm.SAFETY_CAP, 0x401)
    assert not shadow.write(rm.SAFETY_CAP, 0x80000010)
    assert shadow.write(rm.SAFETY_CAP, 0x8)
    shadow.write(rm.CAL_ADDR, 1 << 8 | 63)
    shadow.write(rm.CAL_DATA, 0x1FF)
    assert shadow.regs[rm.CAL_ADDR] == 1 << 8 | 0
    assert shadow.cal[1][63] == 0xFF


# INGRESS
def test_attribution_rules():
    shots = [{"trigger": 100, "close": 200}, {"trigger": 300, "close": 400}]
    inputs = [
        (103, 0, "M", 10, 0), (103, 1, "E", 1, 50),  # event in the marker's cycle
        (201, 2, "E", 2, 60),  # after the close: unattributed
        (250, 3, "M", 5, 0),  # no shot waiting: stray
    ]
    ingress = Ingress()
    ingress.run(shots, inputs)
    assert shots[0]["events"] == [(103, 1, 50)]
    assert ingress.unattributed == [201]
    assert ingress.stray == [250]
    assert shots[1]["missed"]


def test_gating_edges():
    profile = base_profile(gate_start=100, gate_end=8192, range_end=8192)
    snapshot = Snapshot(cfg_id=1, profile=profile, zoom=False, profile_b=False, frame_number=0, dump=False,
                        taps=[1], centre=0, offsets=(0,) * 64, windows=None)
    assert classify(109, 10, 0, snapshot) == "gated"
    assert classify(110, 10, 0, snapshot) == 100 >> 3
    assert classify(8201, 10, 0, snapshot) == 1023
    assert classify(8202, 10, 0, snapshot) == "gated"
    assert classify(9, 10, 0, snapshot) == "gated"


# RECORDS
def test_trailer_fields():
    word = trailer_record(0x12345678, 0xAB, 256, saturated=True, profile_b=True)
    fields = decode_trailer(word)
    assert word >> 63 == 1
    assert (fields["frame_number"], fields["cfg_id"], fields["point_count"]) == (0x12345678, 0xAB, 256)
    assert fields["saturated"] and fields["profile_b"] and not fields["dump"]


def test_point_record_layout():
    profile = base_profile(threshold_k=0)
    snapshot = Snapshot(cfg_id=0x5A, profile=profile, zoom=False, profile_b=False, frame_number=0, dump=False,
                        taps=[1], centre=0, offsets=(0,) * 64, windows=None)
    h = np.zeros(1024, dtype=np.int64)
    h[100] = 8
    echo = process_channel(3, h, snapshot, 21, 0, False)[0]
    word = point_record(echo, 0x5A)
    assert word & 0xFFFFF == ((100 * 64 + 32) << 3)
    assert word >> 20 & 0xFFFF == 8
    assert word >> 36 & 0xFF == 255  # sigma is 0 with no ambient
    assert word >> 44 & 0x3F == 3
    assert word >> 52 & 0xFF == 0x5A


# DMA
def test_rotation_example():
    staging = {"dims": [[0, 1, 1024], [0, 1024, 64], [0, 0, 0], [0, 0, 0]],
               "mods": [[1 | 4 << 16, 65536], [0, 0], [0, 0], [0, 0]], "count": 2 | 1 << 4}
    assert check_load(0, staging) == 0
    table = StreamTable(staging)
    firsts = [table.run_pass(0x1000, 2, 65536)[0] for _ in range(5)]
    assert firsts == [0x1000, 0x1000 + 2 * 65536, 0x1000 + 4 * 65536, 0x1000 + 6 * 65536, 0x1000]


def test_hist_load_refusals():
    staging = {"dims": [[0, 2, 1024], [0, 0, 0], [0, 0, 0], [0, 0, 0]], "mods": [[0, 0]] * 4, "count": 1}
    assert check_load(0, staging) == 1
    staging["dims"][0] = [0, 1, 4]
    assert check_load(0, staging) == 2
    staging["count"] = 5
    assert check_load(0, staging) == 3
    staging["dims"][0] = [0, 1, 8]
    staging["count"] = 1 | 1 << 4
    assert check_load(0, staging) == 4


def test_seed_names_are_stable():
    assert seed_of("coarse_basic_two_targets") == 12797368445986819302


# ZOOM TRACKS
def test_windowed_hit_validates_track_and_misses_expire():
    from lrp_model.process import Echo
    from lrp_model.zoom import Tracks
    profile = base_profile(zoom=1, manual=1, miss_limit=1)
    windows = ((((1, 1000), (0, 0)),) * 64)
    snapshot = Snapshot(cfg_id=1, profile=profile, zoom=True, profile_b=False, frame_number=0, dump=False,
                        taps=[1], centre=0, offsets=(0,) * 64, windows=windows)
    tracks = Tracks()
    hit = Echo(channel=4, rank=0, bin=10, delta=0, distance=1310 * 64, track=1010, intensity=1, confidence=1,
               windowed=True, window=0, saturated=False, clamped=False)
    tracks.apply(snapshot, [hit], [True] * 64)
    assert tracks.tracks[4][0] == {"valid": 1, "centre": 1010, "miss": 0}
    assert not tracks.tracks[4][1]["valid"]
    tracks.apply(snapshot, [], [True] * 64)
    assert tracks.tracks[4][0]["valid"] and tracks.tracks[4][0]["miss"] == 1
    tracks.apply(snapshot, [], [True] * 64)
    assert not tracks.tracks[4][0]["valid"]
    auto = tracks.auto_windows(replace(profile, zoom_shift=1, range_end=2000))
    assert auto[4] == ((0, 0), (0, 0))


def test_auto_window_clamp():
    from lrp_model.zoom import Tracks
    tracks = Tracks()
    tracks.tracks[0][0] = {"valid": 1, "centre": 100, "miss": 0}
    tracks.tracks[0][1] = {"valid": 1, "centre": 8000, "miss": 0}
    profile = base_profile(zoom_shift=2, range_end=8192)
    assert tracks.auto_windows(profile)[0] == ((1, 0), (1, 8192 - 2048))


def test_load_refusal_order_and_full_sizes():
    staging = {"dims": [[0, 1, 0], [0, 0, 0], [0, 0, 0], [0, 0, 0]], "mods": [[0, 0]] * 4, "count": 1 | 5 << 4}
    # a size of 0 is 65,536 and passes, so the modifier count decides
    assert check_load(0, staging) == 4
    staging["dims"][0] = [0, 1, 4]
    assert check_load(0, staging) == 2
    staging["dims"][0] = [0, 2, 4]
    assert check_load(0, staging) == 1
    staging["count"] = 0
    assert check_load(0, staging) == 3
    staging["count"] = 1 | 5 << 4
    assert check_load(1, staging) == 4
    staging["count"] = 1
    assert check_load(1, staging) == 0


def test_point_modifier_of_an_unused_dimension_is_refused():
    staging = {"dims": [[0, 1, 4], [0, 4, 64], [0, 0, 0], [0, 0, 0]],
               "mods": [[2, 512], [0, 0], [0, 0], [0, 0]], "count": 2 | 1 << 4}
    assert check_load(1, staging) == 4
    staging["mods"][0] = [1, 512]
    assert check_load(1, staging) == 0
    # entries past NUM_MODS are not modifiers
    staging["mods"][1] = [3, 1]
    assert check_load(1, staging) == 0
    staging["count"] = 2 | 2 << 4
    assert check_load(1, staging) == 4


def test_streams_before_any_load_write_each_frame_from_the_base():
    for stream, esize, elements in ((0, 2, 65536), (1, 8, 256)):
        table = StreamTable(default_staging(stream))
        for _ in range(2):
            addresses = table.run_pass(0x4000, esize, elements)
            assert addresses == [0x4000 + esize * i for i in range(elements)]


def test_changes_fall_before_or_after_a_pass_start_only_within_its_span():
    windows = [(100, 200), (300, 400)]
    # well before the first pass, inside the first pass's span, between the passes
    assert in_place_choices([(10, 17, None)], windows) == [(1, 1)]
    assert in_place_choices([(150, 157, None)], windows) == [(0, 1), (1, 1)]
    assert in_place_choices([(250, 257, None)], windows) == [(0, 1)]
    # a change can never be undone by a later pass
    assert in_place_choices([(150, 157, None), (350, 357, None)], windows) == [
        (0, 1), (0, 2), (1, 1), (1, 2)]
    assert in_place_choices([], windows) == [(0, 0)]


def test_size_and_count_of_zero_mean_65536():
    staging = {"dims": [[0, 1, 0], [0, 0, 0], [0, 0, 0], [0, 0, 0]],
               "mods": [[0 | 0 << 4, 16], [0, 0], [0, 0], [0, 0]], "count": 1 | 1 << 4}
    table = StreamTable(staging)
    addresses = table.run_pass(0x1000, 2, 65536)
    assert addresses[:2] == [0x1000, 0x1002] and addresses[-1] == 0x1000 + 2 * 65535
    # the outermost dimension's modifier applies once per pass, and a count of 0 never wraps early
    for _ in range(3):
        first = table.run_pass(0x1000, 2, 4)[0]
    assert first == 0x1000 + 2 * 16 * 3
