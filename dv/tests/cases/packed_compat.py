import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import HIST_BASE, POINTS_BASE, load_stream  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_zeros import FORMAT_BIT, ID_PACKED  # noqa: E402

SEED = "packed_compat_release_13_firmware"
FIRST_BASE = 0x18000000  # frame 0, before any load
DUMPS = 4  # frames 0, 2, 4 and 6


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"awready_pct": 85, "wready_pct": 85, "bdelay_max": 6})
    # every other frame is dumped, so a load after a dump frame's trailer is active at the next one
    profile = base_profile(dump_interval=2)

    case.startup()
    case.read(rm.ID, ID_PACKED, 0xFFFFFFFF)
    case.program_kernel(0, [1, 2, 1], 1)
    case.read(rm.DESC_COUNT, 0, FORMAT_BIT)
    case.write(rm.DMA_HIST_BASE, FIRST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    case.write(rm.DMA_CTRL, 3)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(1100 + 55 * channel, 1.3)] for channel in range(64)}
    case.scene(range(2 * DUMPS + 2), profile, Scene(ambient=0.0004, targets=targets))

    # frame 0 runs the table of reset, then the release 1.3 rotation takes over
    case.wait_frames(1)
    case.read_last_frame()
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    load_stream(case, 0, [(0, 1, 1024), (0, 1024, 64)], [(1, 0, 0, 65536, 4)])
    case.read(rm.DMA_STATUS, 0x10, 0x0710)
    case.write(rm.DESC_SEL, 0)
    case.read(rm.DESC_COUNT, 0x12, 0x177)
    for frame in range(2, 2 * DUMPS):
        case.wait_frames(frame)
        case.read_last_frame()
    for addr in (rm.AGE_HIGHER_HIST, rm.AGE_HIGHER_POINTS):
        case.read(addr, 0, 0xFFFFFFFF)
    case.finish()
