import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import HIST_BASE, POINTS_BASE  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_loads import INFO_FORMAT, INFO_VALID, PACKED, ROTATION_DIMS, ROTATION_MODS, load, read_last_dump  # noqa: E402

SEED = "packed_backpressure_wready_tready"
FRAMES = 4


def build(case):
    case.targets = ["drops"]
    # a packed frame needs about half a beat per cycle and the raw point table a burst per
    # frame, so 40% write-ready holds the packer and the readout behind it
    case.plusargs.update({"tready_pct": 25, "awready_pct": 60, "wready_pct": 40, "bdelay_max": 12})
    profile = base_profile(nms_radius=1, threshold_k=48, dump_interval=1)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    load(case, ROTATION_DIMS, ROTATION_MODS, PACKED)
    case.write(rm.DMA_CTRL, 3)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # dense bins, so most groups are one to three bits wide and the packed frames are long
    targets = {channel: [(800 + 1500 * n + 5 * channel, 1.5) for n in range(5)] for channel in range(64)}
    case.scene(range(FRAMES + 3), profile, Scene(ambient=0.0012, targets=targets))

    for frame in range(1, FRAMES + 1):
        case.wait_frames(frame)
        read_last_dump(case, PACKED << 8 | INFO_VALID | 1, INFO_FORMAT | INFO_VALID | 0xFF)
        case.read_last_frame()
    case.finish()
