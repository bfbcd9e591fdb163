from dataclasses import replace
from types import SimpleNamespace

import numpy as np
import pytest

from lrp_model import regmap as rm
from lrp_model.adapt import (FALL, RISE, STAY, AdaptState, Staged, frame_shifts, gate_mask, judge, scaled_intensity,
                             selected, selected_slots, shift_counts, stage, state_word)
from lrp_model.estimator import estimate_frame, pileup_float
from lrp_model.gen import CaseBuilder, base_profile
from lrp_model.ingress import accumulate, classify
from lrp_model.process import (Snapshot, ambient_level, fine_pileup_correct, frame_stage, pileup_correct,
                               process_frame)


def adapt_profile(**fields):
    settings = dict(shots=64, adapt=rm.ADAPT_AUTO, shift_max=2, conf_high=64, int_low=100, int_high=400)
    settings.update(fields)
    return base_profile(**settings)


def bank_of(profile_a, profile_b=None, mode=0):
    bank = rm.Bank(mode=mode, profile_a=profile_a, profile_b=profile_b or base_profile())
    bank.kernel_meta = ((5, 2),) * 4
    return bank


# REGISTER FIELDS
def test_adapt_words_round_trip():
    profile = adapt_profile(adapt=rm.ADAPT_MANUAL, shift_max=5, conf_high=0xA5, int_low=0x1234, int_high=0xFEDC)
    words = profile.words()
    assert words[rm.ADAPT] == 0xA551
    assert words[rm.MARKS] == 0xFEDC1234
    assert rm.Profile.from_words(words) == profile
    assert rm.PROFILE_MASKS[rm.ADAPT] == 0xFF73
    assert base_profile().words()[rm.ADAPT] == 0 and base_profile().words()[rm.MARKS] == 0


def test_new_registers_and_id():
    shadow = rm.Shadow()
    assert shadow.read_static(rm.ID) == 0x4C525015
    for base in (rm.PROFILE_A, rm.PROFILE_B):
        assert not shadow.access_error(base + rm.ADAPT, 0)
        assert not shadow.access_error(base + rm.MARKS, 0)
    shadow.write(rm.PROFILE_A + rm.ADAPT, 0xFFFFFFFF)
    assert shadow.read_static(rm.PROFILE_A + rm.ADAPT) == 0xFF73
    read_only = [rm.LF_SHIFT_SHOTS + 4 * n for n in range(4)]
    read_only += [base + 4 * j for base in (rm.ADAPT_STATE_A, rm.ADAPT_STATE_B) for j in range(8)]
    read_only += [rm.RUN_PROFILE + rm.ADAPT, rm.RUN_PROFILE + rm.MARKS]
    for addr in read_only:
        assert addr in rm.ALL_REGS and shadow.access_error(addr, 0)
    assert rm.ADAPT_STATE_B + 0x20 not in rm.ALL_REGS
    # the word after LF_SHIFT_SHOTS is LF_ECC since ECC came in
    assert rm.LF_SHIFT_SHOTS + 0x10 == rm.LF_ECC


def test_shots_table():
    shadow = rm.Shadow()
    shadow.write(rm.CAL_ADDR, 3 << 8 | 63)
    shadow.write(rm.CAL_DATA, 0xFFFFFFFE)
    assert shadow.read_static(rm.CAL_ADDR) == 3 << 8
    shadow.write(rm.CAL_DATA, 5)
    assert shadow.bank().shots[63] == 6 and shadow.bank().shots[0] == 5
    shadow.write(rm.CAL_ADDR, 3 << 8 | 127)
    assert shadow.read_static(rm.CAL_DATA) == 6
    case = CaseBuilder("shots_table", "shots_table")
    case.program_shots([c % 8 for c in range(64)])
    assert case.shadow.bank().shots == tuple(c % 8 for c in range(64))


def test_program_profile_skips_unchanged_adapt_words():
    case = CaseBuilder("adapt_words", "adapt_words")
    case.program_profile(base_profile())
    assert len(case.ops) == 12
    case.program_profile(adapt_profile(), "B")
    assert len(case.ops) == 26
    assert case.shadow.profile(rm.PROFILE_B) == adapt_profile()


# VALIDATION
@pytest.mark.parametrize("fields, reason", [
    (dict(adapt=3), rm.FIELD_RANGE),
    (dict(adapt=rm.ADAPT_MANUAL, spatial=1, weight_centre=16), rm.SPATIAL_ADAPT),
    (dict(adapt=rm.ADAPT_OFF, spatial=1, weight_centre=16), rm.REASON_NONE),
    (dict(shots=64, shift_max=2), rm.REASON_NONE),
    (dict(shots=61, shift_max=2), rm.REASON_NONE),
    (dict(shots=60, shift_max=2), rm.ADAPT_SHOTS),
    (dict(adapt=rm.ADAPT_MANUAL, shots=60, shift_max=2), rm.ADAPT_SHOTS),
    (dict(adapt=rm.ADAPT_OFF, shots=60, shift_max=7), rm.REASON_NONE),
    (dict(int_low=100, int_high=399), rm.ADAPT_MARKS),
    (dict(int_low=0, int_high=0), rm.REASON_NONE),
    (dict(conf_high=63), rm.ADAPT_MARKS),
    (dict(adapt=rm.ADAPT_MANUAL, conf_high=0, int_high=0), rm.REASON_NONE),
    (dict(shots=60, shift_max=2, conf_high=0), rm.ADAPT_SHOTS),
])
def test_adapt_reasons(fields, reason):
    assert rm.validate(bank_of(adapt_profile(**fields))) == (reason, 0)


def test_adapt_reasons_of_profile_b():
    good = adapt_profile()
    bad = adapt_profile(int_high=0)
    assert rm.validate(bank_of(good, bad, mode=2)) == (rm.ADAPT_MARKS, 1)
    assert rm.validate(bank_of(good, bad, mode=0)) == (rm.REASON_NONE, 0)
    assert rm.validate(bank_of(replace(bad, int_low=0, shift_max=3), bad, mode=2)) == (rm.ADAPT_SHOTS, 0)


# SELECTION AND COUNTS
def test_slot_selection_and_gates():
    assert [n for n in range(20) if selected(n, 2)] == [0, 4, 8, 12, 16]
    assert all(selected(n, 0) for n in range(9))
    assert all(selected(0, s) for s in range(8))
    shifts = tuple(c % 4 for c in range(64))
    mask = (1 << 64) - 1 & ~(1 << 4)
    assert gate_mask(mask, shifts, 0) == mask
    odd = gate_mask(mask, shifts, 3)
    assert [c for c in range(64) if odd >> c & 1] == [c for c in range(64) if c % 4 == 0 and c != 4]
    six = gate_mask(mask, shifts, 6)
    assert [c for c in range(64) if six >> c & 1] == [c for c in range(64) if c % 4 in (0, 1) and c != 4]


def test_shift_counts():
    # ten slots, all fired: shots not a multiple of 2^s
    assert shift_counts(range(10)) == (10, 5, 3, 2, 1, 1, 1, 1)
    assert [selected_slots(10, s) for s in range(8)] == [10, 5, 3, 2, 1, 1, 1, 1]
    # suppressed slots 0, 3 and 4 leave the higher counts short
    assert shift_counts([1, 2, 5, 6, 7, 8, 9]) == (7, 3, 1, 1, 0, 0, 0, 0)
    assert shift_counts([]) == (0,) * 8


def coarse_snapshot(profile, shifts=(0,) * 64, taps=(1, 2, 1), centre=1):
    return Snapshot(cfg_id=1, profile=profile, zoom=False, profile_b=False, frame_number=0, dump=False,
                    taps=list(taps), centre=centre, offsets=(0,) * 64, windows=((((0, 0), (0, 0)),) * 64),
                    shifts=tuple(shifts))


def test_unselected_slots_are_gated():
    shifts = [0] * 64
    shifts[1] = 2
    snapshot = coarse_snapshot(adapt_profile(), shifts)
    assert classify(1000, 10, 1, snapshot, slot=4) == 990 >> 3
    assert classify(1000, 10, 1, snapshot, slot=5) == "gated"
    assert classify(1000, 10, 0, snapshot, slot=5) == 990 >> 3
    shots = [{"missed": False, "start_time": 10, "slot": n, "events": [(0, 1, 1000), (0, 0, 1000)]}
             for n in range(6)]
    counts = accumulate(shots, snapshot)
    assert counts.accepted == 8 and counts.gated == 4
    assert counts.raw[1, 990 >> 3] == 2 and counts.raw[0, 990 >> 3] == 6


def test_pre_window_counts_skip_unselected_slots():
    profile = adapt_profile(zoom=1, manual=1, zoom_shift=1, fine_pileup=1, fine_dead_time=16)
    windows = tuple(((1, 2000), (0, 0)) for _ in range(64))
    shifts = [1] * 64
    snapshot = replace(coarse_snapshot(profile, shifts), zoom=True, windows=windows)
    shots = [{"missed": False, "start_time": 0, "slot": n, "events": [(0, 3, 1990), (0, 3, 2005)]}
             for n in range(5)]
    counts = accumulate(shots, snapshot)
    assert counts.pre_window[3, 0] == 3
    assert counts.raw[3, (2005 - 2000) >> 1] == 3 and counts.gated == 4


# SCALING AND S_c
def test_intensity_scaling_corners():
    counts = (10, 5, 3, 2, 1, 1, 1, 1)
    assert scaled_intensity(1001, 0, counts) == 1001
    assert scaled_intensity(1001, 1, counts) == 2002
    assert scaled_intensity(1001, 2, counts) == 3336  # floor(10010 / 3)
    assert scaled_intensity(1001, 3, counts) == 5005
    assert scaled_intensity(65535, 1, counts) == 65535
    assert scaled_intensity(7000, 4, counts) == 65535
    assert scaled_intensity(6553, 4, counts) == 65530
    assert scaled_intensity(500, 2, (7, 3, 0, 0, 0, 0, 0, 0)) == 0
    assert scaled_intensity(0, 2, counts) == 0


def one_target(shots_counts, shift, profile, height=200):
    hist = np.zeros((64, 1024), dtype=np.int64)
    hist[5, 300:303] = (height // 2, height, height // 2)
    hist[5, 900:1000:7] = 1
    shifts = [0] * 64
    shifts[5] = shift
    snapshot = coarse_snapshot(profile, shifts)
    return process_frame(hist, snapshot, shots_counts, np.zeros(64, dtype=np.int64), [False] * 64)


def test_scaled_intensity_of_an_echo():
    profile = adapt_profile(adapt=rm.ADAPT_MANUAL)
    counts = (40, 20, 10, 5, 3, 2, 1, 1)
    plain = one_target(counts, 0, profile)
    halved = one_target(counts, 1, profile)
    assert plain and halved
    assert plain[0].raw_intensity == plain[0].intensity == halved[0].raw_intensity
    assert halved[0].intensity == min(65535, plain[0].raw_intensity * 40 // 20)
    assert (halved[0].distance, halved[0].confidence) == (plain[0].distance, plain[0].confidence)
    assert one_target(counts, 5, profile)[0].intensity == plain[0].raw_intensity * 20


def test_channel_uses_its_own_shot_count():
    profile = adapt_profile(adapt=rm.ADAPT_MANUAL, pileup_enable=1, dead_time=8)
    h = np.zeros(1024, dtype=np.int64)
    h[200] = 30
    h[900:1000] = 1
    shifts = [0] * 64
    shifts[2] = 3
    snapshot = coarse_snapshot(profile, shifts)
    counts = (80, 40, 20, 10, 5, 3, 2, 1)
    hist = np.zeros((64, 1024), dtype=np.int64)
    hist[2] = h
    hist[3] = h
    stage = frame_stage(hist, snapshot, counts, np.zeros(64, dtype=np.int64), [False] * 64)
    assert np.array_equal(stage[2].values, pileup_correct(h, 10, 8)[0])
    assert np.array_equal(stage[3].values, pileup_correct(h, 80, 8)[0])
    assert not np.array_equal(stage[2].values, stage[3].values)


def test_zero_selected_shots_give_zero():
    h = np.zeros(1024, dtype=np.int64)
    c, clamped = pileup_correct(h, 0, 8)
    assert not c.any() and not clamped
    profile = adapt_profile(zoom=1, manual=1, zoom_shift=1, fine_pileup=1, fine_dead_time=16,
                            gate_start=0, gate_end=8192)
    windows = ((1, 2000), (1, 5000))
    c, clamped = fine_pileup_correct(h, 0, profile, windows, (0, 0))
    assert not c.any() and not clamped
    assert ambient_level(c, profile, True, windows, 0, shots=0) == 0
    assert ambient_level(c, profile, False, windows, 0, shots=0) == 0
    shifts = [0] * 64
    shifts[7] = 4
    snapshot = replace(coarse_snapshot(profile, shifts), zoom=True, windows=(windows,) * 64)
    hist = np.zeros((64, 1024), dtype=np.int64)
    echoes = process_frame(hist, snapshot, (40, 20, 10, 5, 0, 0, 0, 0), np.zeros(64, dtype=np.int64), [False] * 64)
    assert not [e for e in echoes if e.channel == 7]
    estimates = estimate_frame(hist, snapshot, (40, 20, 10, 5, 0, 0, 0, 0), np.zeros(64, dtype=np.int64))
    assert not estimates[7]


def test_float_estimator_takes_each_channels_shots():
    profile = adapt_profile(adapt=rm.ADAPT_MANUAL, pileup_enable=1, dead_time=8)
    h = np.zeros(1024, dtype=np.int64)
    h[200] = 6
    h[201] = 3
    shifts = [0] * 64
    shifts[9] = 2
    snapshot = coarse_snapshot(profile, shifts)
    counts = (64, 32, 16, 8, 4, 2, 1, 1)
    hist = np.zeros((64, 1024), dtype=np.int64)
    hist[9] = h
    hist[9, 900:1000:3] = 1
    zeros = np.zeros(64, dtype=np.int64)
    own = estimate_frame(hist, snapshot, counts, zeros)[9]
    assert own and own == estimate_frame(hist, coarse_snapshot(profile), 16, zeros)[9]
    assert own != estimate_frame(hist, coarse_snapshot(profile), 64, zeros)[9]
    stage = frame_stage(hist, snapshot, counts, zeros, [False] * 64)
    assert np.allclose(stage[9].values / 256, pileup_float(hist[9], 16, 8), atol=0.01)


# AUTO RULE
def echo(channel, intensity, confidence, rank=0):
    return SimpleNamespace(channel=channel, rank=rank, raw_intensity=intensity, confidence=confidence)


def test_judge_rise_fall_stay():
    profile = adapt_profile(int_low=100, int_high=400, conf_high=80)
    assert judge(profile, None, True) == RISE
    assert judge(profile, echo(0, 10, 0), True) == RISE
    assert judge(profile, echo(0, 400, 80), False) == RISE
    assert judge(profile, echo(0, 399, 255), False) == STAY
    assert judge(profile, echo(0, 65535, 79), False) == STAY
    assert judge(profile, echo(0, 100, 0), False) == STAY
    assert judge(profile, echo(0, 99, 255), False) == FALL
    assert judge(profile, None, False) == FALL


def test_staging_uses_echo_zero_of_enabled_channels():
    profile = adapt_profile(channel_mask=0b1111, int_low=100, int_high=400, conf_high=80)
    echoes = [echo(0, 50, 200, rank=0), echo(0, 900, 200, rank=1), echo(1, 500, 90)]
    saturated = [False, False, True, False] + [True] * 60
    staged = stage(1, profile, False, (0,) * 64, (64,) * 8, echoes, saturated)
    assert staged.results == {0: FALL, 1: RISE, 2: RISE, 3: FALL}
    assert stage(1, replace(profile, adapt=rm.ADAPT_MANUAL), False, (0,) * 64, (64,) * 8, echoes, saturated) is None


def seeded_state(shots_table=(0,) * 64, profile_a=None, profile_b=None, cfg_id=1):
    bank = rm.Bank(profile_a=profile_a or adapt_profile(), profile_b=profile_b or adapt_profile(shift_max=1),
                   shots=tuple(shots_table), cfg_id=cfg_id)
    state = AdaptState()
    assert state.boundary(bank, None)
    return state, bank


def staged_of(bank, results, shifts=None, counts=None, cfg_id=None, profile_b=False):
    profile = bank.profile_b if profile_b else bank.profile_a
    shifts = shifts or tuple(bank.shots)
    counts = counts or shift_counts(range(profile.shots))
    return Staged(bank.cfg_id if cfg_id is None else cfg_id, profile, profile_b, shifts, counts, results)


def test_apply_rise_fall_stay_and_clamps():
    table = [0] * 64
    table[1], table[2], table[3] = 1, 2, 3
    state, bank = seeded_state(table)
    assert state.tables[0][:4] == [0, 1, 2, 2]  # SHIFT_MAX 2 of profile A
    assert state.tables[1][:4] == [0, 1, 1, 1]  # SHIFT_MAX 1 of profile B
    shifts = tuple(state.tables[0])
    results = {0: FALL, 1: RISE, 2: RISE, 3: STAY, 4: RISE}
    assert not state.boundary(bank, staged_of(bank, results, shifts))
    assert state.tables[0][:5] == [0, 2, 2, 2, 1]
    assert state.tables[1][:5] == [0, 1, 1, 1, 0]
    shifts = tuple(state.tables[0])
    state.boundary(bank, staged_of(bank, {1: FALL, 4: FALL, 5: STAY}, shifts))
    assert state.tables[0][:6] == [0, 1, 2, 2, 0, 0]


def test_stale_results_are_dropped():
    state, bank = seeded_state()
    before = tuple(state.tables[0])
    stale = list(before)
    stale[6] = 1
    state.boundary(bank, staged_of(bank, {6: RISE, 7: RISE}, tuple(stale)))
    assert state.tables[0][6] == 0 and state.tables[0][7] == 1
    assert (6, False, "stale") in state.dropped


def test_incomplete_frames_are_dropped():
    state, bank = seeded_state()
    state.tables[0][8] = 2
    state.tables[0][9] = 1
    shifts = tuple(state.tables[0])
    # slot 4 suppressed is selected at shifts 0, 1 and 2, so every count falls short
    fired = [n for n in range(64) if n != 4]
    state.boundary(bank, staged_of(bank, {8: FALL, 9: FALL, 10: RISE}, shifts, shift_counts(fired)))
    assert state.tables[0][8:11] == [2, 1, 0]
    assert {(c, False, "incomplete") for c in (8, 9, 10)} <= set(state.dropped)
    # slot 5 is selected only at shift 0
    fired = [n for n in range(64) if n != 5]
    state.boundary(bank, staged_of(bank, {8: FALL, 9: FALL, 10: RISE}, tuple(state.tables[0]), shift_counts(fired)))
    assert state.tables[0][8:11] == [1, 0, 0]


def test_shots_not_a_multiple_keep_results():
    profile = adapt_profile(shots=61)
    state, bank = seeded_state(profile_a=profile)
    state.tables[0][1] = 2
    state.boundary(bank, staged_of(bank, {1: FALL}, tuple(state.tables[0]), shift_counts(range(61))))
    assert state.tables[0][1] == 1


def test_older_ids_are_dropped_and_new_ids_seed():
    table = [3] * 64
    state, bank = seeded_state(table)
    assert state.tables[0][0] == 2
    # a result staged under an older ID, applied at a boundary of the current ID
    state.boundary(bank, staged_of(bank, {0: FALL}, tuple(state.tables[0]), cfg_id=7))
    assert state.tables[0][0] == 2 and (0, False, "id") in state.dropped
    state.boundary(bank, staged_of(bank, {0: FALL}, tuple(state.tables[0])))
    assert state.tables[0][0] == 1
    # a new ID seeds both tables again, and the result of the same boundary is lost
    newer = replace(bank, cfg_id=2, shots=(1,) * 64, profile_b=adapt_profile(shift_max=0))
    assert state.boundary(newer, staged_of(bank, {0: RISE}, tuple(state.tables[0])))
    assert state.tables[0] == [1] * 64 and state.tables[1] == [0] * 64
    # the next boundary of the new ID drops a result of the old one
    state.boundary(newer, staged_of(bank, {0: RISE}, tuple(state.tables[0]), cfg_id=1))
    assert state.tables[0][0] == 1
    assert state.seed_id == 2


def test_state_words():
    table = [c % 8 for c in range(64)]
    assert state_word(table, 0) == 0x76543210
    assert state_word(table, 7) == 0x76543210
    table = [0] * 64
    table[63] = 5
    assert state_word(table, 7) == 5 << 28 and state_word(table, 6) == 0


def test_frame_shifts_by_adapt_field():
    bank = rm.Bank(shots=tuple(c % 8 for c in range(64)))
    auto_table = tuple(7 - c % 8 for c in range(64))
    assert frame_shifts(bank, adapt_profile(adapt=rm.ADAPT_OFF, shift_max=7), auto_table) == (0,) * 64
    assert frame_shifts(bank, adapt_profile(adapt=rm.ADAPT_MANUAL, shift_max=3), auto_table) == \
        tuple(min(c % 8, 3) for c in range(64))
    assert frame_shifts(bank, adapt_profile(adapt=rm.ADAPT_AUTO), auto_table) == auto_table
