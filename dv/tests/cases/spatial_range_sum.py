import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from spatial_scenes import PLAIN_SUM, spatial_range  # noqa: E402

SEED = "spatial_range_plain_sum_cols8"


def build(case):
    spatial_range(case, PLAIN_SUM, 8, "sum", centroid_plain=1, centroid_pileup=0)
