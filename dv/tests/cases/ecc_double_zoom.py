import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402

SEED = "ecc_double_zoom_auto_windows"


def build(case):
    case.targets = ["drops"]
    case.cover = ["zoom_windows"]
    frame_profile = ecc.profile(zoom=1, manual=0, zoom_shift=2, miss_limit=2, threshold_k=96, dump_interval=1)

    ecc.start(case, frame_profile, mode=1)
    targets = {channel: [(900 + 90 * channel, 1.5)] for channel in range(48)}
    for channel in range(16):
        targets[channel].append((6500 + 10 * channel, 1.0))
    case.scene(range(ecc.UE_FRAMES + 3), frame_profile, Scene(ambient=0.002, targets=targets))

    # tracked channels, each row in its first window's half of the bins
    ecc.ue_sequence(case, frame_profile, ((5, 130), (20, 300), (40, 70)))
