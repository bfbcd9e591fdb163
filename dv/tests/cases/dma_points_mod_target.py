import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import HIST_BASE, POINTS_BASE, load_stream  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402

SEED = "dma_points_mod_target_unused_dimension"
OFFSET, STRIDE, SIZE = 0, 1, 2
FRAMES = 8
REASON_MOD_TARGET = 4
REFUSED_BIT = 1 << rm.IRQ_DMA_REFUSED

# point-stream tables whose modifiers target a dimension at or above NUM_DIMS
REFUSED_LOADS = [
    ([(0, 1, 4), (0, 4, 64)], [(2, OFFSET, 0, 512, 2)]),
    ([(0, 1, 256)], [(0, OFFSET, 0, 256, 2), (3, STRIDE, 0, 1, 2)]),
    ([(0, 1, 16), (0, 16, 4), (0, 64, 4)], [(1, OFFSET, 0, 8, 2), (3, SIZE, 1, 1, 2)]),
    ([(0, 1, 8), (0, 8, 32)], [(2, OFFSET, 0, 256, 2), (2, STRIDE, 0, 1, 2), (3, OFFSET, 1, 8, 2),
                               (2, SIZE, 0, 1, 2)]),
]


def load_with_stale_entry(case):
    """Point table of one modifier whose unused second staging entry targets dimension 3."""
    entries = [((0, 1, 256), (0, OFFSET, 0, 256, 2)), ((0, 0, 0), (3, OFFSET, 0, 8, 2))]
    for index, ((offset, stride, size), (target, param, subtract, displacement, count)) in enumerate(entries):
        case.write(rm.DESC_SEL, 1 | index << 1)
        case.write(rm.DIM_OFFSET, offset)
        case.write(rm.DIM_STRIDE, stride)
        case.write(rm.DIM_SIZE, size)
        case.write(rm.MOD_CTRL, target | param << 4 | subtract << 8 | count << 16)
        case.write(rm.MOD_DISP, displacement)
    case.write(rm.DESC_SEL, 1)
    case.write(rm.DESC_COUNT, 1 | 1 << 4)
    case.write(rm.DMA_LOAD, 1)
    case.idle(16)


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"awready_pct": 80, "wready_pct": 80, "bdelay_max": 6})
    profile = base_profile(dump_interval=2)
    targets = {channel: [(1300 + 45 * channel, 1.2)] for channel in range(64)}

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    load_stream(case, 0, [(0, 1, 1024), (0, 1024, 64)], [(1, OFFSET, 0, 65536, 3)])
    load_stream(case, 1, [(0, 1, 256)], [(0, OFFSET, 0, 256, 4)])
    case.read(rm.DMA_STATUS, 0x30, 0x7730)
    case.write(rm.DMA_CTRL, 3)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()
    case.scene(range(FRAMES + 3), profile, Scene(ambient=0.0003, targets=targets))

    # each refusal lands while frames run on the table loaded above
    for frame, (dims, mods) in enumerate(REFUSED_LOADS, 1):
        case.wait_frames(frame)
        load_stream(case, 1, dims, mods)
        case.read(rm.DMA_STATUS, REASON_MOD_TARGET << 12, 0x7700)
        case.read(rm.IRQ_STATUS, REFUSED_BIT, REFUSED_BIT)
        case.write(rm.IRQ_STATUS, REFUSED_BIT)
        case.read(rm.IRQ_STATUS, 0, REFUSED_BIT)
    # staging entries past NUM_MODS are no modifiers, so this load is accepted
    case.wait_frames(len(REFUSED_LOADS) + 1)
    load_with_stale_entry(case)
    case.read(rm.DMA_STATUS, 0x30, 0x7730)
    case.wait_frames(FRAMES)
    case.read_last_frame()
    case.finish()
