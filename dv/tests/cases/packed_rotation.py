import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_zeros import (ID_PACKED, frame_hist, packed_length, read_frame_shifts, read_last_dump,  # noqa: E402
                          setup_packed, strobe_plusargs)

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

    case.startup()
    case.read(rm.ID, ID_PACKED, 0xFFFFFFFF)
    case.program_kernel(0, [1, 2, 1], 1)
    setup_packed(case)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    for frame, length in enumerate(lengths):
        case.wait_frames(frame + 1)
        case.read_last_frame()
        read_frame_shifts(case, [0] * 64)
        read_last_dump(case, frame, 1, True, length, shifts=[0] * 64)
    for addr in (rm.AGE_HIGHER_HIST, rm.AGE_HIGHER_POINTS):
        case.read(addr, 0, 0xFFFFFFFF)
    case.finish()
