from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "dma_rotation_four_slots"
FRAMES = 6
HIST_BASE = 0x10000000
POINTS_BASE = 0x20000000


def load_stream(case, stream, dims, mods):
    """dims: (offset, stride, size); mods: (target, param, subtract, displacement, count)."""
    for index in range(4):
        case.write(rm.DESC_SEL, stream | index << 1)
        offset, stride, size = dims[index] if index < len(dims) else (0, 0, 0)
        case.write(rm.DIM_OFFSET, offset)
        case.write(rm.DIM_STRIDE, stride)
        case.write(rm.DIM_SIZE, size)
        target, param, subtract, displacement, count = mods[index] if index < len(mods) else (0, 0, 0, 0, 0)
        case.write(rm.MOD_CTRL, target | param << 4 | subtract << 8 | count << 16)
        case.write(rm.MOD_DISP, displacement)
    case.write(rm.DESC_SEL, stream)
    case.write(rm.DESC_COUNT, len(dims) | len(mods) << 4)
    case.write(rm.DMA_LOAD, stream)
    case.idle(16)


def setup_dma(case):
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    case.read(rm.DMA_HIST_BASE, HIST_BASE, 0xFFFFFFFF)

    # refused loads keep no table
    load_stream(case, 0, [(0, 1, 4), (0, 1024, 64)], [])
    case.read(rm.DMA_STATUS, 2 << 8, 0x700)
    load_stream(case, 0, [(0, 1, 1024), (0, 1024, 64)], [(0, 0, 0, 8, 2)])
    case.read(rm.DMA_STATUS, 4 << 8, 0x700)
    load_stream(case, 1, [(0, 1, 256)], [(1, 0, 0, 256, 3)])
    case.read(rm.DMA_STATUS, 4 << 12, 0x7000)
    load_stream(case, 0, [(0, 1, 1024), (0, 1024, 64)], [(1, 0, 0, 65536, 4)])
    load_stream(case, 1, [(0, 1, 256)], [(0, 0, 0, 256, 3)])
    case.read(rm.DMA_STATUS, 0, 0x7700)
    case.write(rm.DMA_CTRL, 3)


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"awready_pct": 70, "wready_pct": 80, "bdelay_max": 12})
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
    for addr in (rm.AGE_HIGHER_HIST, rm.AGE_HIGHER_POINTS):
        case.read(addr, 0, 0xFFFFFFFF)
    case.finish()
