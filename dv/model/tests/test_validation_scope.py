import itertools
from dataclasses import replace

import pytest

from lrp_model import regmap as rm
from lrp_model.gen import base_profile

COARSE, ZOOM, INTERLEAVE, MODE_3 = range(4)
START = 3000
CHANNEL = 37
ZOOM_SHIFTS = (0, 1)  # B's span differs from A's, so each profile's own span is used
LATENESS = ("neither", "a", "b", "both")


def window_table():
    windows = [[(0, 0), (0, 0)] for _ in range(64)]
    windows[CHANNEL][1] = (1, START)
    # invalid entries are ignored, however late
    windows[5][0] = (0, 16383)
    return tuple(tuple(channel) for channel in windows)


def profile_of(is_b, zoom, manual, late):
    """The window ends exactly at range_end when on time and one tick past it when late."""
    shift = ZOOM_SHIFTS[is_b]
    range_end = START + (512 << shift) - (1 if late else 0)
    return base_profile(gate_end=2048, range_end=range_end, zoom_shift=shift, zoom=zoom, manual=manual)


def bank_of(mode, zoom, manual, lateness):
    late = (lateness in ("a", "both"), lateness in ("b", "both"))
    profiles = [profile_of(is_b, zoom[is_b], manual[is_b], late[is_b]) for is_b in (0, 1)]
    return rm.Bank(mode=mode, profile_a=profiles[0], profile_b=profiles[1], windows=window_table())


# SPECIFICATION RULE
def runs_zoom(mode, is_b, zoom_bit):
    """Binning column of the modes table. MODE 3 has no row there, so no profile runs zoom."""
    if mode == ZOOM:
        return not is_b
    if mode == INTERLEAVE:
        return bool(zoom_bit)
    return False


def expected(mode, zoom, manual, lateness):
    late = (lateness in ("a", "both"), lateness in ("b", "both"))
    refused = [runs_zoom(mode, is_b, zoom[is_b]) and manual[is_b] and late[is_b] for is_b in (0, 1)]
    codes_a = [rm.ZOOM_WINDOW] if refused[0] else []
    if mode == MODE_3:
        codes_a.append(rm.FIELD_RANGE)
    if codes_a:
        return min(codes_a), 0
    if mode == INTERLEAVE and refused[1]:
        return rm.ZOOM_WINDOW, 1
    return rm.REASON_NONE, 0


# CROSS
BITS = list(itertools.product((0, 1), repeat=2))


@pytest.mark.parametrize("mode", [COARSE, ZOOM, INTERLEAVE, MODE_3])
@pytest.mark.parametrize("zoom", BITS, ids=lambda bits: "zoom%d%d" % bits)
@pytest.mark.parametrize("manual", BITS, ids=lambda bits: "manual%d%d" % bits)
def test_zoom_window_scope(mode, zoom, manual):
    # both profiles pass every other check
    baseline = bank_of(mode, zoom, manual, "neither")
    assert rm.validate(replace(baseline, mode=INTERLEAVE)) == (rm.REASON_NONE, 0)
    if mode != MODE_3:
        assert rm.validate(baseline) == (rm.REASON_NONE, 0)

    seen = {lateness: rm.validate(bank_of(mode, zoom, manual, lateness)) for lateness in LATENESS}
    wanted = {lateness: expected(mode, zoom, manual, lateness) for lateness in LATENESS}
    assert seen == wanted


# REPORTING ORDER
def test_profile_a_failure_hides_profile_b_zoom_window():
    bank = bank_of(INTERLEAVE, (0, 1), (1, 1), "both")
    assert rm.validate(bank) == (rm.ZOOM_WINDOW, 1)
    bank.profile_a = replace(bank.profile_a, nms_radius=5)
    assert rm.validate(bank) == (rm.FIELD_RANGE, 0)


def test_lower_code_wins_over_field_range_in_mode_3():
    # a lower code still shows through MODE 3, so a zoom window refusal there would be reported
    bank = bank_of(MODE_3, (1, 1), (1, 1), "both")
    bank.kernel_meta = ((3, 3),) + ((1, 0),) * 3
    assert rm.validate(bank) == (rm.KERNEL, 0)
