import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import HIST_BASE, POINTS_BASE, load_stream  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402

SEED = "held_frames_slow_write_data"
FRAMES = 5


def build(case):
    case.targets = ["drops"]
    # a dump at a third of the write data rate stalls the readout past the next boundary
    case.plusargs.update({"awready_pct": 60, "wready_pct": 30, "bdelay_max": 10})
    profile = base_profile(dump_interval=1)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    load_stream(case, 0, [(0, 1, 1024), (0, 1024, 64)], [])
    load_stream(case, 1, [(0, 1, 256)], [])
    case.write(rm.DMA_CTRL, 3)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.write(rm.IRQ_ENABLE, 1 << 6)
    case.enable()

    targets = {channel: [(1300 + 45 * channel, 1.2)] for channel in range(64)}
    case.scene(range(FRAMES + 3), profile, Scene(ambient=0.0003, targets=targets))
    for frame in range(1, FRAMES + 1):
        case.wait_frames(frame)
        case.read(rm.STATUS)
        case.read_last_frame()
    case.finish()
