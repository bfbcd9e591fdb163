from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "dma_no_load_contiguous_frames"
BASES = [(0x10000000, 0x20000000), (0x18000000, 0x28000000)]
FRAMES_PER_ROUND = 2
ROUND_IDLE = 26000  # past the second boundary of a round, well before the third


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"awready_pct": 80, "wready_pct": 80, "bdelay_max": 6})
    profile = base_profile(dump_interval=1)
    targets = {channel: [(1100 + 55 * channel, 1.2)] for channel in range(64)}

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_profile(profile)
    case.read(rm.DMA_STATUS, 0, 0x17730)
    case.write(rm.DMA_CTRL, 3)

    # each round moves both bases while no frame is in flight
    frames = 0
    for round_number, (hist_base, points_base) in enumerate(BASES):
        case.write(rm.DMA_HIST_BASE, hist_base)
        case.write(rm.DMA_POINTS_BASE, points_base)
        case.commit(reason=0, cfg_id=round_number + 1)
        case.scene(range(frames, frames + FRAMES_PER_ROUND), profile, Scene(ambient=0.0003, targets=targets))
        case.enable()
        case.wait_id(round_number + 1)
        case.idle(ROUND_IDLE)
        case.enable(False)
        frames += FRAMES_PER_ROUND
        case.wait_frames(frames)
        case.idle(2000)
        case.read_last_frame()
    case.read(rm.DMA_STATUS, 0, 0x17731)
    case.finish()
