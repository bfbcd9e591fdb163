from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "zoom_auto_tracks_and_fallback"
FRAMES = 12
LOSS_FRAME = 5


def build(case):
    case.targets = ["drops"]
    case.cover = ["zoom_windows", "zoom_fallback"]
    profile = base_profile(zoom=1, manual=0, zoom_shift=2, miss_limit=2, threshold_k=96)

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.write(rm.MODE, 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    steady = {channel: [(900 + 90 * channel, 1.5)] for channel in range(48)}
    for channel in range(16):
        steady[channel].append((6500 + 10 * channel, 1.0))
    lost = {channel: targets for channel, targets in steady.items() if channel < 32}
    dark = [channel for channel in range(64) if not 32 <= channel < 48]
    case.scene(range(LOSS_FRAME), profile, Scene(ambient=0.002, targets=steady))
    # channels 32 to 47 go dark, so their tracks miss until they drop and the channels fall back
    case.scene(range(LOSS_FRAME, FRAMES + 2), profile, Scene(ambient=0.002, targets=lost, channels=dark))

    for frame in range(2, FRAMES + 1, 2):
        case.wait_frames(frame)
        case.read_last_frame()
    case.finish()
