import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_zeros import (frame_hist, packed_length, read_dumps, start_packed, strobe_plusargs)  # noqa: E402

SEED = "packed_rotation_four_slots"
# ambient per frame, so that the frames that land in a slot later are shorter or longer than the
# frame they overwrite
AMBIENTS = (0.0008, 0.0, 0.0025, 0.0002, 0.0001, 0.0016)


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"awready_pct": 80, "wready_pct": 85, "bdelay_max": 8})
    strobe_plusargs(case)
    profile = base_profile(dump_interval=1)

    targets = {channel: [(900 + 70 * channel, 1.2)] for channel in range(64)}
    lengths = []
    for frame, ambient in enumerate(AMBIENTS):
        case.scene([frame], profile, Scene(ambient=ambient, targets=targets if ambient else {}))
        lengths.append(packed_length(frame_hist(case, frame, profile)))
    case.scene(range(len(AMBIENTS), len(AMBIENTS) + 3), profile, Scene(ambient=0.0004, targets=targets))
    if len(set(lengths)) != len(lengths):
        raise ValueError(f"{case.name}: frame lengths {lengths} repeat")

    start_packed(case, profile)
    read_dumps(case, lengths)
    for addr in (rm.AGE_HIGHER_HIST, rm.AGE_HIGHER_POINTS):
        case.read(addr, 0, 0xFFFFFFFF)
    case.finish()
