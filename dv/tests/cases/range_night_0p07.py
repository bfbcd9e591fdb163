import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from range_scenes import night  # noqa: E402

SEED = "range_night_ambient_0p07"


def build(case):
    night(case, 0.07, "ambient_0.07")
