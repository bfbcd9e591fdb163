import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402

SEED = "ecc_free_rows_and_init_sweep"
FRAMES = 5
AFTER_SWEEP = 3000  # past the 1,024 cycles of the init sweep, long before the first frame
# (buffer, channel, group, stored bit, second bit) of flips in the release cycle, which the sweep
# must erase because it writes every row from that cycle on
ERASED = ((0, 0, 0, 0, -1), (0, 17, 5, 63, 64), (0, 63, 15, 71, -1), (1, 0, 0, 1, 2),
          (1, 31, 9, 40, -1), (1, 48, 3, 70, 71), (0, 5, 7, 33, -1), (1, 40, 12, 16, 17))
# flips stored in FREE rows, counted by the next frame on their buffer
BEFORE_FIRST = {0: ((3, 2, 11), (9, 14, 66), (50, 1, 15), (60, 8, 47)),
                1: ((4, 4, 0), (22, 11, 64), (35, 6, 31), (62, 0, 55))}
AFTER_TRAILER = {0: ((6, 2, 12), (21, 10, 68), (33, 3, 5), (44, 9, 50), (58, 15, 23)),
                 1: ((7, 1, 3), (26, 13, 69), (39, 7, 44))}


def row_in(channel, group, bank_seed):
    return bank_seed % ecc.BANKS, channel << 4 | group


def build(case):
    case.targets = ["drops"]
    frame_profile = ecc.profile(dump_interval=1)

    for buffer, channel, group, first, second in ERASED:
        bank, row = row_in(channel, group, channel + group)
        ecc.flip(case, "release", 0, 0, buffer, bank, row, first, second)
        ecc.peek(case, "release", 0, AFTER_SWEEP - 1, "zero", buffer, bank, row)
    for buffer, flips in BEFORE_FIRST.items():
        for channel, group, stored_bit in flips:
            bank, row = row_in(channel, group, 3 * channel)
            ecc.flip(case, "release", 0, AFTER_SWEEP, buffer, bank, row, stored_bit)
    for buffer, flips in AFTER_TRAILER.items():
        for channel, group, stored_bit in flips:
            bank, row = row_in(channel, group, 5 * channel + 1)
            ecc.flip(case, "trailer", buffer, ecc.AFTER_TRAILER, buffer, bank, row, stored_bit)

    ecc.start(case, frame_profile)
    targets = {channel: [(700 + 45 * channel, 1.2)] for channel in range(64)}
    case.scene(range(FRAMES + 2), frame_profile, Scene(ambient=0.0005, targets=targets))
    case.enable()

    expected = [len(BEFORE_FIRST[0]), len(BEFORE_FIRST[1]), len(AFTER_TRAILER[0]), len(AFTER_TRAILER[1]), 0]
    for frame, ce in enumerate(expected):
        case.wait_frames(frame + 1)
        ecc.frame_ecc(case, ce=ce, ue=0, dumped=True)
    ecc.totals(case, ce=sum(expected), ue=0, status=ecc.STATUS_CE)
    ecc.never_held(case)
    case.read_last_frame()
    case.finish()
