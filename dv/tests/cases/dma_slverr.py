import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import HIST_BASE, setup_dma  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402

SEED = "dma_slverr_mid_second_dump"
FRAMES = 5
BEATS_PER_DUMP = 64 * 1024 * 2 // 16


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"awready_pct": 80, "wready_pct": 80, "bdelay_max": 8,
                          "bresp_err_beat": BEATS_PER_DUMP + BEATS_PER_DUMP // 2,
                          "hist_addr_lo": f"{HIST_BASE:08x}", "hist_addr_hi": f"{HIST_BASE + 4 * 65536 * 2:08x}"})
    profile = base_profile(dump_interval=1)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    setup_dma(case)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(1000 + 60 * channel, 1.2)] for channel in range(64)}
    case.scene(range(FRAMES + 3), profile, Scene(ambient=0.0003, targets=targets))
    for frame in range(1, FRAMES + 1):
        case.wait_frames(frame)
        case.read_last_frame()
    case.read(rm.DMA_STATUS, 1, 1)
    case.read(rm.DMA_ERR_ADDR)
    case.write(rm.DMA_STATUS, 1)
    case.read(rm.DMA_STATUS, 0, 1)
    case.finish()
