from dataclasses import replace

import pytest

from lrp_model import regmap as rm
from lrp_model.gen import CaseBuilder, base_profile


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
    assert shadow.read_static(rm.ID) == 0x4C525013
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
    assert rm.LF_SHIFT_SHOTS + 0x10 not in rm.ALL_REGS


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
