import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from spatial_scenes import GAUSS, spatial_range  # noqa: E402

SEED = "spatial_range_gauss_weights_cols8"


def build(case):
    spatial_range(case, GAUSS, 8, "gauss", centroid_plain=0, centroid_pileup=1)
