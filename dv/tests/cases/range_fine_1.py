import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fine_scenes import fine_range  # noqa: E402

SEED = "range_fine_pileup_ambient_1"


def build(case):
    fine_range(case, 1.0, "fine_ambient_1")
