from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "zoom_reacquire_after_fallback"
FRAMES = 14
DARK_FRAMES = range(3, 8)


def build(case):
    case.targets = ["drops"]
    case.cover = ["zoom_windows", "zoom_fallback"]
    profile = base_profile(zoom=1, manual=0, zoom_shift=1, miss_limit=1, threshold_k=96)

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.write(rm.MODE, 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # channels 16 to 31 go dark until their tracks drop, then return and are found again
    targets = {channel: [(1100 + 80 * channel, 1.5)] for channel in range(32)}
    lit = [channel for channel in range(64) if not 16 <= channel < 32]
    for frame in range(FRAMES + 2):
        channels = lit if frame in DARK_FRAMES else range(64)
        case.scene([frame], profile, Scene(ambient=0.002, targets=targets, channels=channels))

    for frame in range(2, FRAMES + 1, 2):
        case.wait_frames(frame)
        case.read_last_frame()
    case.finish()
