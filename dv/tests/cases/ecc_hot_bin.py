import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402

SEED = "ecc_hot_bin_and_four_lanes"
FRAMES = 2
PERIOD = 800
STORM = 2400  # events a shot, 600 cycles at four a cycle
HOT = (9, 500)  # channel and bin, lane 3 of its row
LANES = (20, 520)  # channel and the first bin of a row whose lanes take turns, one a cycle
MID_STORM = 300  # cycles after a trigger, inside the storm
AFTER_STORM = 700  # past the storm and its updates, before the next trigger
INJECT_BIT = 50  # bit 2 of lane 3, the hot count itself
STORM_FLIPS = ((2, 50), (3, 0), (4, 70), (5, 33), (6, 63), (7, 64), (8, 17), (9, 51))  # slot, bit


def hot_shot():
    channel, bin_index = HOT
    return [(channel, 8 * bin_index + 3)] * STORM


def lane_shot():
    channel, first = LANES
    cycle = [(channel, 8 * (first + 16 * lane) + 3) for lane in range(4) for _ in range(4)]
    return cycle * (STORM // len(cycle))


def build(case):
    case.targets = ["drops"]
    frame_profile = ecc.profile(period_cyc=PERIOD, spad_off=600, tdc_bound=80, dump_interval=1)
    close = frame_profile.spad_off + frame_profile.tdc_bound
    hot = ecc.place(*HOT)
    lanes = ecc.place(*LANES)

    ecc.start(case, frame_profile, kernel=((1,), 0))

    # frame 0: the hot bin in every slot, with an injection armed on its row
    for ordinal in range(ecc.SHOTS):
        case.shot_events(0, ordinal, 0, hot_shot(), close)
    armed = ecc.inject_word(INJECT_BIT, *hot)
    case.write(ecc.ECC_INJECT, armed)
    case.read(ecc.ECC_INJECT, armed, 0xFFFFFFFF)

    # frame 1: the hot bin and the four-lane row in turn, flipped in mid-storm
    for ordinal in range(ecc.SHOTS):
        case.shot_events(1, ordinal, 0, hot_shot() if ordinal % 2 == 0 else lane_shot(), close)
    for slot, stored_bit in STORM_FLIPS:
        bank, row = hot if slot % 2 == 0 else lanes
        ecc.flip(case, "sync", 1, slot * PERIOD + MID_STORM, 1, bank, row, stored_bit)
        ecc.peek(case, "sync", 1, slot * PERIOD + AFTER_STORM, "clean", 1, bank, row)

    # The injection cannot fire while the storm keeps a younger update in flight, so it fires on
    # the storm's last write of slot 0 and the next storm corrects it.
    ecc.two_frames(case, 0)
    ecc.frame_ecc(case, ce=1, ue=0, dumped=True)
    case.read(ecc.ECC_INJECT, armed & ~(1 << 31), 0xFFFFFFFF)
    case.wait_frames(FRAMES)
    ecc.frame_ecc(case, ce=0, ue=0, dumped=True)
    ecc.totals(case, ce=1, ue=0, status=ecc.STATUS_CE | ecc.STATUS_INJECT_FIRED)
    ecc.never_held(case)
    case.read_last_frame()
    case.finish()
