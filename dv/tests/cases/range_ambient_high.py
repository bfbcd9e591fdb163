import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model.gen import Scene  # noqa: E402
from range_scenes import (LONG_SHOT, coarse_profile, coarse_targets, interleaved, tick_rate,  # noqa: E402
                          zoom_layout, zoom_profile)

SEED = "range_ambient_high"
HIGH = 1.0  # counts per coarse bin per frame


def build(case):
    case.targets = ["range", "drops"]
    case.range_modes = ["ambient_high", "ambient_high_coarse", "ambient_high_zoom"]
    # twice the shots and the longer shot window, so that the ambient fits the four TDC lanes
    timing = dict(shots=42, **LONG_SHOT)
    coarse = coarse_profile(**timing)
    zoom = zoom_profile(**timing)
    windows, zoom_targets = zoom_layout(case.rng)
    # the same light in both binnings, a quarter of a count per zoom bin
    rate = tick_rate(HIGH, 1 << coarse.bin_shift, coarse.shots)
    interleaved(case, coarse, zoom, Scene(ambient=rate, targets=coarse_targets(case.rng)),
                Scene(ambient=rate, targets=zoom_targets), label="ambient_high", windows=windows)
