from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "fine_pileup_interleave_coarse_dead_time"
FRAMES = 10
DEAD_TICKS = 32


def build(case):
    case.targets = ["drops"]
    # the coarse profile carries fine settings that must not touch it, and the zoom profile a coarse
    # dead time that only its channels without windows use
    coarse = base_profile(shots=60, pileup_enable=1, dead_time=DEAD_TICKS >> 3, fine_pileup=1, fine_dead_time=90,
                          kernel=0, threshold_k=96)
    zoom = base_profile(shots=60, zoom=1, manual=1, zoom_shift=1, pileup_enable=1, dead_time=DEAD_TICKS >> 3,
                        fine_pileup=1, fine_dead_time=DEAD_TICKS >> 1, kernel=1, threshold_k=96, nms_radius=3)

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_kernel(1, [1, 2, 3, 4, 5, 4, 3, 2, 1], 4)
    # every fourth channel has no window and falls back to coarse binning in the zoom frames
    windows = [((channel % 4 != 3, 1200 + 30 * channel), (channel % 4 == 1, 4500)) for channel in range(64)]
    case.program_windows(windows)
    case.write(rm.MODE, 2)
    case.program_profile(coarse, "A")
    case.program_profile(zoom, "B")
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(1500 + 30 * channel, 1.5), (4900, 1.0), (7000, 1.0)] for channel in range(64)}
    case.scene(range(FRAMES + 2), coarse, Scene(ambient=0.0015, targets=targets, dead_ticks=DEAD_TICKS))
    for frame in range(2, FRAMES + 1, 2):
        case.wait_frames(frame)
        case.read_last_frame()
    case.finish()
