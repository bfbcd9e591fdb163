import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402
from spatial_scenes import GAUSS, neighbours  # noqa: E402

SEED = "ecc_double_spatial_cols8"
COLS = 8
# an inner channel with eight neighbours, an edge channel and a corner
PLACES = ((27, 0), (39, 0), (63, 0))


def build(case):
    case.targets = ["drops"]
    frame_profile = ecc.profile(spatial=1, spatial_gate=0, threshold_k=96, dump_interval=1, **GAUSS)

    ecc.start(case, frame_profile, mode=rm.cols_field(COLS) << 4)
    targets = {channel: [(1400 + 8 * channel, 1.5)] for channel in range(64)}
    case.scene(range(ecc.UE_FRAMES + 3), frame_profile, Scene(ambient=0.0004, targets=targets))

    places = [(channel, (1400 + 8 * channel) >> 3) for channel, _ in PLACES]
    case.notes.append("flagged with their neighbours: " + "; ".join(
        f"{channel}: {sorted(n for n, _ in neighbours(channel, COLS))}" for channel, _ in places))
    ecc.ue_sequence(case, frame_profile, places)
