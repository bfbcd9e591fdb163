import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import ChannelScene, auto, fill, read_frame, short_slot_profile  # noqa: E402

SEED = "adapt_auto_zoom_tracks_and_fallback"
FRAMES = 12
LOSS_FRAME = 5
SHIFT_MAX = 2


def build(case):
    case.targets = ["drops"]
    case.cover = ["zoom_windows", "zoom_fallback"]
    profile = auto(short_slot_profile(zoom=1, manual=0, zoom_shift=2, miss_limit=2, threshold_k=96, fine_pileup=1,
                                      fine_dead_time=8), SHIFT_MAX, conf_high=96, int_low=20, int_high=80)

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_shots([(channel // 4) % 3 for channel in range(64)])
    case.program_mode(1, 8)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # returns of four strengths on 48 channels, and 16 channels with ambient only, which never get a window
    ambient = {channel: 0.0004 for channel in range(64)}
    steady = {c: [(900 + 90 * c, (0.4, 1.0, 2.5, 6.0)[c % 4])] for c in range(48)}
    for c in range(16):
        steady[c].append((6500 + 10 * c, 1.0))
    # channels 32 to 47 lose their returns, miss until their tracks drop, and fall back
    lost = {c: targets for c, targets in steady.items() if c < 32}
    fill(case, range(LOSS_FRAME), profile, ChannelScene(ambient, steady, sigma_ticks=8.0))
    fill(case, range(LOSS_FRAME, FRAMES + 2), profile, ChannelScene(ambient, lost, sigma_ticks=8.0))

    for frame in range(1, FRAMES + 1):
        case.wait_frames(frame)
        read_frame(case)
    case.finish()
