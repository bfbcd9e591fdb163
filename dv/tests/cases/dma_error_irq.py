import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import HIST_BASE, setup_dma  # noqa: E402
from dma_slverr import BEATS_PER_DUMP  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402

SEED = "dma_error_irq_first_read"
FRAMES = 3
ERROR_BIT = 1 << rm.IRQ_DMA_ERROR


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"awready_pct": 80, "wready_pct": 80, "bdelay_max": 8,
                          "bresp_err_beat": BEATS_PER_DUMP + BEATS_PER_DUMP // 3,
                          "hist_addr_lo": f"{HIST_BASE:08x}", "hist_addr_hi": f"{HIST_BASE + 4 * 65536 * 2:08x}"})
    profile = base_profile(dump_interval=1)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    setup_dma(case)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.write(rm.IRQ_ENABLE, ERROR_BIT)
    case.enable()

    # irq_o rises with the error of frame 1's dump and falls with the clears below
    targets = {channel: [(1100 + 60 * channel, 1.2)] for channel in range(64)}
    case.scene(range(FRAMES + 3), profile, Scene(ambient=0.0003, targets=targets))
    case.wait_frames(2)
    case.read(rm.DMA_STATUS, 1, 1)
    case.read(rm.DMA_ERR_ADDR)
    case.read(rm.IRQ_STATUS, ERROR_BIT, ERROR_BIT)
    case.write(rm.IRQ_STATUS, ERROR_BIT)
    case.write(rm.DMA_STATUS, 1)
    case.read(rm.DMA_STATUS, 0, 1)
    case.read(rm.IRQ_STATUS, 0, ERROR_BIT)
    case.wait_frames(FRAMES)
    case.read_last_frame()
    case.finish()
