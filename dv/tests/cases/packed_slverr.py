import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import HIST_BASE  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_loads import (INFO_DMA_ERROR, INFO_FORMAT, INFO_VALID, PACKED, ROTATION_DIMS, ROTATION_MODS,  # noqa: E402
                          SLOT_ELEMENTS, load, read_last_dump)

SEED = "packed_slverr_mid_second_dump"
FRAMES = 4
ZERO_FRAME_BEATS = 197
# Frame 1 packs to about 1,100 beats at this ambient (groups of width 1 and 2), so the error
# lands near its middle whatever the draw.
ERROR_BEAT = ZERO_FRAME_BEATS + 500
ERROR_BIT = 1 << rm.IRQ_DMA_ERROR
INFO_MASK = INFO_FORMAT | INFO_DMA_ERROR | INFO_VALID | 0xFF


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"awready_pct": 80, "wready_pct": 80, "bdelay_max": 8, "bresp_err_beat": ERROR_BEAT,
                          "hist_addr_lo": f"{HIST_BASE:08x}",
                          "hist_addr_hi": f"{HIST_BASE + 4 * SLOT_ELEMENTS * 2:08x}"})
    profile = base_profile(dump_interval=1)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    load(case, ROTATION_DIMS, ROTATION_MODS, PACKED)
    case.write(rm.DMA_CTRL, 1)
    case.write(rm.IRQ_ENABLE, ERROR_BIT)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # frame 0 is empty, so its dump is the shortest packed frame and the error beat falls in frame 1
    targets = {channel: [(1000 + 60 * channel, 1.2)] for channel in range(64)}
    case.scene([0], profile, Scene(ambient=0.0, targets={}))
    case.scene(range(1, FRAMES + 2), profile, Scene(ambient=0.002, targets=targets))

    case.wait_frames(1)
    read_last_dump(case, PACKED << 8 | INFO_VALID | 1, INFO_MASK)
    case.wait_frames(2)
    read_last_dump(case, PACKED << 8 | INFO_DMA_ERROR | INFO_VALID | 1, INFO_MASK)
    case.read(rm.DMA_STATUS, 1, 1)
    case.read(rm.DMA_ERR_ADDR)
    case.read(rm.IRQ_STATUS, ERROR_BIT, ERROR_BIT)
    case.write(rm.IRQ_STATUS, ERROR_BIT)
    case.write(rm.DMA_STATUS, 1)
    case.read(rm.DMA_STATUS, 0, 1)

    # the passes after the error land in their own slots
    for frame in range(3, FRAMES + 1):
        case.wait_frames(frame)
        read_last_dump(case, PACKED << 8 | INFO_VALID | 1, INFO_MASK)
        case.read_last_frame()
    case.read(rm.IRQ_STATUS, 0, ERROR_BIT)
    case.finish()
