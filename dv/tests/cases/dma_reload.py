import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import HIST_BASE, POINTS_BASE, load_stream  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402

SEED = "dma_reload_modifiers_every_dimension"
OFFSET, STRIDE, SIZE = 0, 1, 2
HIST_DIMS = [(0, 1, 1024), (0, 1024, 16), (0, 16384, 2), (0, 32768, 2)]
POINTS_DIMS = [(0, 1, 4), (0, 4, 16), (0, 64, 2), (0, 128, 2)]

# (target, parameter, subtract, displacement, count); every parameter on every dimension
HIST_LOADS = [
    [(1, OFFSET, 0, 65536, 2), (2, STRIDE, 0, 1024, 2), (3, SIZE, 1, 1, 2), (1, SIZE, 1, 2, 3)],
    [(1, STRIDE, 0, 1024, 2), (2, OFFSET, 0, 65536, 3), (2, SIZE, 1, 1, 2), (3, OFFSET, 1, 1024, 2)],
    [(3, STRIDE, 0, 4096, 2)],
]
POINTS_LOADS = [
    [(0, OFFSET, 0, 256, 2), (1, STRIDE, 0, 4, 2)],
    [(0, STRIDE, 0, 1, 2), (0, SIZE, 1, 1, 3), (2, OFFSET, 0, 512, 2)],
    [(3, STRIDE, 1, 64, 2), (2, SIZE, 0, 1, 2), (3, SIZE, 1, 1, 2), (1, OFFSET, 1, 8, 2)],
]
FRAMES_PER_TABLE = 2
ROUND_IDLE = 26000  # past the second boundary of a round, well before the third


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"awready_pct": 80, "wready_pct": 80, "bdelay_max": 6})
    profile = base_profile(dump_interval=1)
    targets = {channel: [(1200 + 50 * channel, 1.2)] for channel in range(64)}

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    load_stream(case, 0, HIST_DIMS, [])
    load_stream(case, 1, POINTS_DIMS, [])
    case.read(rm.DMA_STATUS, 0x30, 0x7730)
    case.write(rm.DMA_CTRL, 3)
    case.program_profile(profile)

    # each new table replaces one that has run, loaded while no frame is in flight; a round
    # enables frames until its second boundary has passed, so it runs exactly two frames
    frames = 0
    for round_number, (hist_mods, points_mods) in enumerate([([], [])] + list(zip(HIST_LOADS, POINTS_LOADS))):
        if hist_mods or points_mods:
            load_stream(case, 0, HIST_DIMS, hist_mods)
            load_stream(case, 1, POINTS_DIMS, points_mods)
            case.read(rm.DMA_STATUS, 0x30, 0x7730)
        case.commit(reason=0, cfg_id=round_number + 1)
        case.scene(range(frames, frames + FRAMES_PER_TABLE), profile, Scene(ambient=0.0003, targets=targets))
        case.enable()
        case.wait_id(round_number + 1)
        case.idle(ROUND_IDLE)
        case.enable(False)
        frames += FRAMES_PER_TABLE
        case.wait_frames(frames)
        case.idle(2000)
        case.read_last_frame()
    for addr in (rm.AGE_HIGHER_HIST, rm.AGE_HIGHER_POINTS):
        case.read(addr, 0, 0xFFFFFFFF)
    case.finish()
