import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_zeros import (ID_PACKED, frame_hist, packed_length, read_frame_shifts, read_last_dump,  # noqa: E402
                          setup_packed, strobe_plusargs)

SEED = "packed_long_pattern"
ROWS = 128  # 131,072 elements a slot, almost twice the largest packed frame
SLOTS = 3
LONG_DIMS = [(0, 1, 1024), (0, 1024, ROWS)]
LONG_MODS = [(1, 0, 0, 1024 * ROWS, SLOTS)]
AMBIENTS = (0.001, 0.0, 0.0003)


def build(case):
    case.targets = ["drops"]
    strobe_plusargs(case, SLOTS * 1024 * ROWS)
    profile = base_profile(dump_interval=1)

    targets = {channel: [(2000 + 40 * channel, 1.0)] for channel in range(64)}
    lengths = []
    for frame, ambient in enumerate(AMBIENTS):
        case.scene([frame], profile, Scene(ambient=ambient, targets=targets if ambient else {}))
        lengths.append(packed_length(frame_hist(case, frame, profile)))
    case.scene(range(len(AMBIENTS), len(AMBIENTS) + 3), profile, Scene(ambient=0.0, targets={}))

    case.startup()
    case.read(rm.ID, ID_PACKED, 0xFFFFFFFF)
    case.program_kernel(0, [1, 2, 1], 1)
    setup_packed(case, LONG_DIMS, LONG_MODS)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # each frame ends its pass early, and the next one starts at the top of the next slot
    for frame, length in enumerate(lengths):
        case.wait_frames(frame + 1)
        case.read_last_frame()
        read_frame_shifts(case, [0] * 64)
        read_last_dump(case, frame, 1, True, length, shifts=[0] * 64)
    for addr in (rm.AGE_HIGHER_HIST, rm.AGE_HIGHER_POINTS):
        case.read(addr, 0, 0xFFFFFFFF)
    case.finish()
