import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from range_scenes import night  # noqa: E402

SEED = "range_night_ambient_0p001"


def build(case):
    # the highest threshold factor puts single ambient counts just below the threshold
    night(case, 0.001, "ambient_0.001", threshold_k=255)
