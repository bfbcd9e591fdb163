import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fine_scenes import DEAD_TICKS, FINE_DEAD_TIME, photon_rate  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from range_scenes import LONG_SHOT, ZOOM_KERNEL  # noqa: E402

SEED = "fine_pileup_overlapping_auto_windows"
FRAMES = 10
SHOTS = 100
SPACING = 400  # ticks between the two returns, so the AUTO windows overlap by 312 bins


def build(case):
    case.targets = ["drops", "no_false_echoes"]
    case.cover = ["zoom_windows"]
    # window 0 takes both returns, so window 1 starts with 312 empty bins and its track misses
    # every frame; the miss limit keeps it
    profile = base_profile(**LONG_SHOT, shots=SHOTS, zoom=1, manual=0, zoom_shift=1, miss_limit=15, kernel=1,
                           nms_radius=4, threshold_k=128, fine_pileup=1, fine_dead_time=FINE_DEAD_TIME)

    case.startup()
    case.program_kernel(1, ZOOM_KERNEL, len(ZOOM_KERNEL) // 2)
    case.write(rm.MODE, 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    delays = {}
    for channel in range(64):
        first = float(case.rng.uniform(1500, 6000))
        delays[channel] = [first, first + SPACING]
    case.zoom_targets = delays
    targets = {channel: [(row[0], 1.5), (row[1], 1.0)] for channel, row in delays.items()}
    scene = Scene(ambient=photon_rate(1.0, SHOTS), targets=targets, dead_ticks=DEAD_TICKS)
    case.scene(range(FRAMES + 2), profile, scene, label="overlap")
    for frame in range(2, FRAMES + 1, 2):
        case.wait_frames(frame)
        case.read_last_frame()
    case.finish()
