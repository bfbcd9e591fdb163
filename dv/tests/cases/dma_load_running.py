import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_reload import HIST_DIMS, POINTS_DIMS  # noqa: E402
from dma_rotation import HIST_BASE, POINTS_BASE, load_stream  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402

SEED = "dma_load_running_after_boundary"


def build(case):
    case.targets = ["drops"]
    profile = base_profile(dump_interval=1)
    targets = {channel: [(1200 + 50 * channel, 1.2)] for channel in range(64)}
    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    load_stream(case, 0, HIST_DIMS, [])
    load_stream(case, 1, POINTS_DIMS, [])
    case.write(rm.DMA_CTRL, 3)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()
    case.scene(range(8), profile, Scene(ambient=0.0003, targets=targets))
    # the loads land after frame 1's boundary and before its passes start
    case.wait_frames(1)
    load_stream(case, 0, HIST_DIMS, [(1, 0, 0, 65536, 2)])
    load_stream(case, 1, POINTS_DIMS, [(0, 0, 0, 256, 2)])
    case.wait_frames(4)
    case.read_last_frame()
    case.finish()
