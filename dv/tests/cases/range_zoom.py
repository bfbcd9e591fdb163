import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model.gen import Scene  # noqa: E402
from range_scenes import (LONG_SHOT, NORMAL, ZOOM_SHIFT, interleaved, tick_rate, zoom_layout,  # noqa: E402
                          zoom_profile)

SEED = "range_zoom_manual_windows"


def build(case):
    case.targets = ["range", "drops"]
    case.range_modes = ["zoom"]
    parabolic = zoom_profile(**LONG_SHOT)
    centroid = zoom_profile(centroid=1, **LONG_SHOT)
    windows, targets = zoom_layout(case.rng)
    scene = Scene(ambient=tick_rate(NORMAL, 1 << ZOOM_SHIFT, parabolic.shots), targets=targets)
    # both profiles zoom, so INTERLEAVE alternates the interpolation only
    interleaved(case, parabolic, centroid, scene, scene, windows=windows)
