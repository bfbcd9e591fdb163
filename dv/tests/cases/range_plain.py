import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model.gen import Scene  # noqa: E402
from range_scenes import NORMAL, coarse_profile, coarse_targets, interleaved, tick_rate  # noqa: E402

SEED = "range_plain_parabolic_and_centroid"


def build(case):
    case.targets = ["range", "drops"]
    case.range_modes = ["plain_parabolic", "plain_centroid", "coarse", "ambient_normal"]
    parabolic = coarse_profile()
    centroid = coarse_profile(centroid=1)
    rate = tick_rate(NORMAL, 1 << parabolic.bin_shift, parabolic.shots)
    scene = Scene(ambient=rate, targets=coarse_targets(case.rng))
    interleaved(case, parabolic, centroid, scene, scene, label="ambient_normal")
