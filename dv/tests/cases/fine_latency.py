from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "fine_pileup_latency_windowed_channels"
FRAMES = 3


def build(case):
    case.targets = ["latency", "drops"]
    profile = base_profile(zoom=1, manual=1, zoom_shift=1, nms_radius=1, fine_pileup=1, fine_dead_time=127)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    windows = [((1, 600 + 5 * channel), (1, 3000 + 5 * channel)) for channel in range(64)]
    case.program_windows(windows)
    case.write(rm.MODE, 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # more returns than echo slots in every window, so every channel sends four points
    targets = {channel: [(start + 200 + 250 * n, 1.5) for _, start in windows[channel] for n in range(3)]
               for channel in range(64)}
    case.scene(range(FRAMES + 2), profile, Scene(ambient=0.0002, targets=targets, dead_ticks=254))

    case.wait_frames(FRAMES)
    case.read_last_frame()
    case.finish()
