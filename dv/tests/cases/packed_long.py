import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_zeros import (frame_hist, packed_length, read_dumps, start_packed, strobe_plusargs)  # noqa: E402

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

    start_packed(case, profile, LONG_DIMS, LONG_MODS)

    # each frame ends its pass early, and the next one starts at the top of the next slot
    read_dumps(case, lengths)
    for addr in (rm.AGE_HIGHER_HIST, rm.AGE_HIGHER_POINTS):
        case.read(addr, 0, 0xFFFFFFFF)
    case.finish()
