import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model.gen import Scene  # noqa: E402
from spatial_scenes import GATE_TWO, GAUSS, spatial_profile, start  # noqa: E402

SEED = "spatial_zoom_auto_tracks_fallback_beside_windows"
FRAMES = 14
COLS = 4
OFFSETS = (300 * 64, -300 * 64, 300 * 64 + 32, -300 * 64 - 33)  # 1/64 tick, channel modulo 4


def build(case):
    case.targets = ["drops"]
    case.cover = ["zoom_windows", "zoom_tracks_hold"]
    case.plusargs["max_cycles"] = 3000000
    # column 1 of the grid sees only sky, keeps coarse binning and is filtered beside windowed channels
    profile = spatial_profile(GAUSS, gate=GATE_TWO, zoom=1, manual=0, zoom_shift=0, miss_limit=2)
    delays = {}
    for channel in range(64):
        if channel % COLS == 1:
            continue
        while True:
            first, second = sorted(float(d) for d in case.rng.uniform(800, 7000, size=2))
            if second - first > 1200:
                delays[channel] = [first, second]
                break
    case.zoom_targets = delays
    targets = {channel: [(delay, 2.0) for delay in row] for channel, row in delays.items()}
    case.scene(range(FRAMES + 2), profile, Scene(ambient=0.0002, targets=targets, sigma_ticks=4.0))

    start(case, 1, COLS, profile, offsets=[OFFSETS[channel % 4] for channel in range(64)])
    for frame in range(2, FRAMES + 1, 4):
        case.wait_frames(frame)
        case.read_last_frame()
    case.wait_frames(FRAMES)
    case.finish()
