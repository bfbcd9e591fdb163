import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import RELEASE_IDLE, Scene  # noqa: E402

SEED = "ecc_reset_with_flips_and_injection"
# No ambient and returns only in the upper half of the bins, so rows of groups 0 to 7 see no
# update, and channels from 16 up are out of the readout's reach until well after the reset.
STORED_IN_FRAME = ((16, 1, 5, -1), (20, 3, 9, 66), (33, 0, 70, -1), (47, 7, 12, 13))  # channel, group, bits
STORED_FREE = ((18, 2, 30, -1), (25, 6, 64, 65), (63, 4, 1, -1))
INJECT_PLACE = (40, 5)  # channel and group of the armed row
RESET_DELAY = 300
RESET_CYCLES = 7


def configure(case, frame_profile):
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    ecc.setup_dumps(case)
    case.program_profile(frame_profile)
    case.commit(reason=0, cfg_id=1)
    case.write(rm.IRQ_ENABLE, ecc.ALL_IRQS)


def row_of(channel, group):
    return (channel + 3 * group) % ecc.BANKS, channel << 4 | group


def build(case):
    case.targets = ["drops"]
    case.cover = ["reset"]
    frame_profile = ecc.profile(dump_interval=1)
    targets = {channel: [(4300 + 50 * channel, 1.5)] for channel in range(64)}

    stored = []
    for channel, group, first, second in STORED_IN_FRAME:
        stored.append((1,) + row_of(channel, group))
        ecc.flip(case, "sync", 1, ecc.quiet(0), *stored[-1], first, second)
    for channel, group, first, second in STORED_FREE:
        stored.append((0,) + row_of(channel, group))
        ecc.flip(case, "trailer", 0, ecc.AFTER_TRAILER, *stored[-1], first, second)

    case.startup()
    configure(case, frame_profile)
    case.enable()
    case.scene(range(4), frame_profile, Scene(ambient=0.0, targets=targets))
    case.wait_frames(1)
    armed = ecc.inject_word(9, *row_of(*INJECT_PLACE), bit_b=10, double=True)
    case.write(ecc.ECC_INJECT, armed)
    case.read(ecc.ECC_INJECT, armed, 0xFFFFFFFF)
    case.idle(RESET_DELAY)

    # reset while the flips are stored and the injection is armed
    case.reset(RESET_CYCLES)
    # the init sweep leaves every flipped row as its zero code word
    for buffer, bank, row in stored:
        ecc.peek(case, "release", 0, 2000, "zero", buffer, bank, row)
    case.read(rm.ID, rm.ID_VALUE, 0xFFFFFFFF)
    ecc.read_exact(case, ecc.ECC_INJECT, 0)
    ecc.totals(case, ce=0, ue=0, status=0)
    case.idle(RELEASE_IDLE)
    configure(case, frame_profile)
    case.enable()
    case.scene(range(4), frame_profile, Scene(ambient=0.0, targets=targets))
    for frame in range(2):
        case.wait_frames(frame + 1)
        ecc.frame_ecc(case, ce=0, ue=0, dumped=True)
    ecc.totals(case, ce=0, ue=0, status=0)
    ecc.read_exact(case, ecc.ECC_INJECT, 0)
    case.read_last_frame()
    case.finish()
