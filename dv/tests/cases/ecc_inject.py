import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402

SEED = "ecc_inject_update_clear_and_idle"
ROUNDS = 3
# Returns only in the upper half of the bins and no ambient, so rows of groups 0 to 7 see no
# update and only the readout writes them.
UPDATE_ROW = (3, (4300 + 50 * 3) >> 3)  # channel and bin of a row with updates
UPDATE_BIT = 7
CLEAR_ROW = (12, 2 * 64 + 5)  # channel and bin of a row without updates
CLEAR_BITS = (20, 68)
NOTHING_BIT = 100  # past the 72 stored bits, so firing flips nothing
NOTHING_ROW = (40, (4300 + 50 * 40) >> 3)  # channel and bin of a row with updates
ARMED_IDLE = 5000


def round_of_two(case, first, expected):
    ecc.two_frames(case, first)
    ecc.frame_ecc(case, *expected[0], dumped=True)
    case.wait_frames(first + 2)
    ecc.frame_ecc(case, *expected[1], dumped=True)


def build(case):
    case.targets = ["drops"]
    frame_profile = ecc.profile(dump_interval=1)
    update_place = ecc.place(*UPDATE_ROW)
    clear_place = ecc.place(*CLEAR_ROW)

    ecc.start(case, frame_profile)
    targets = {channel: [(4300 + 50 * channel, 1.5)] for channel in range(64)}
    case.scene(range(2 * ROUNDS + 1), frame_profile, Scene(ambient=0.0, targets=targets))
    case.read(ecc.ECC_INJECT, 0, 0xFFFFFFFF)

    # update path: the first write is an update of frame 0, and the flip is corrected in frame 0
    armed = ecc.inject_word(UPDATE_BIT, *update_place)
    case.write(ecc.ECC_INJECT, armed)
    case.read(ecc.ECC_INJECT, armed, 0xFFFFFFFF)
    round_of_two(case, 0, ((1, 0), (0, 0)))
    case.read(ecc.ECC_INJECT, armed & ~(1 << 31), 0xFFFFFFFF)
    ecc.totals(case, ce=1, ue=0, status=ecc.STATUS_CE | ecc.STATUS_INJECT_FIRED)
    ecc.clear_status(case)

    # clear path: frame 2's readout writes the double flip into its FREE row, and frame 4's
    # readout finds it
    armed = ecc.inject_word(CLEAR_BITS[0], *clear_place, bit_b=CLEAR_BITS[1], double=True)
    case.write(ecc.ECC_INJECT, armed)
    round_of_two(case, 2, ((0, 0), (0, 0)))
    case.read(ecc.ECC_INJECT, armed & ~(1 << 31), 0xFFFFFFFF)
    ecc.totals(case, ce=1, ue=0, status=ecc.STATUS_INJECT_FIRED)
    ecc.clear_status(case)

    # an index past the word fires on the next write to the row and flips nothing
    armed = ecc.inject_word(NOTHING_BIT, *ecc.place(*NOTHING_ROW))
    case.write(ecc.ECC_INJECT, armed)
    round_of_two(case, 4, ((0, 1, 1 << CLEAR_ROW[0]), (0, 0)))
    case.read(ecc.ECC_INJECT, armed & ~(1 << 31), 0xFFFFFFFF)
    capture = ecc.capture_word(0, *clear_place, ecc.flip_syndrome(*CLEAR_BITS))
    ecc.totals(case, ce=1, ue=1, status=ecc.STATUS_UE | ecc.STATUS_INJECT_FIRED, capture=capture)

    # with no frame running, nothing matches, not even any row of the bank, and the injection
    # stays armed
    ecc.clear_status(case)
    armed = ecc.inject_word(0, 0, 0, any_row=True)
    case.write(ecc.ECC_INJECT, armed)
    case.idle(ARMED_IDLE)
    case.read(ecc.ECC_INJECT, armed, 0xFFFFFFFF)
    case.read(ecc.ECC_STATUS, 0, 0x7)
    case.write(rm.COUNTER_CLEAR, 1)
    ecc.read_exact(case, ecc.ECC_CE_COUNT, 0)
    ecc.read_exact(case, ecc.ECC_UE_COUNT, 0)
    case.write(ecc.ECC_INJECT, armed & ~(1 << 31))
    case.read(ecc.ECC_INJECT, armed & ~(1 << 31), 0xFFFFFFFF)
    ecc.never_held(case)
    case.read_last_frame()
    case.finish()
