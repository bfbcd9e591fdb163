import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
from adapt_scenes import SPIKE_KERNEL, auto  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402

SEED = "ecc_double_adapt_auto"
SHIFT_MAX = 1
SHOTS = 32  # the fewest that ADAPT takes at SHIFT_MAX 1, rounded up


def build(case):
    case.targets = ["drops"]
    frame_profile = auto(ecc.profile(shots=SHOTS, threshold_k=64, dump_interval=1), SHIFT_MAX)

    ecc.start(case, frame_profile, kernel=(SPIKE_KERNEL, 0), shots=[channel % 2 for channel in range(64)])
    targets = {channel: [(1000 + 80 * channel, 3.0 if channel % 3 else 0.3)] for channel in range(64)}
    case.scene(range(ecc.UE_FRAMES + 3), frame_profile, Scene(ambient=0.0002, targets=targets))

    # a flagged channel's AUTO entry stays as it was, which the model judges from these reads
    ecc.ue_sequence(case, frame_profile, [(channel, (1000 + 80 * channel) >> 3) for channel in (4, 17, 44)],
                    after_frame=lambda case: case.read_adapt_state("A"))
