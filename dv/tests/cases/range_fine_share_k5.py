import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fine_scenes import share_range  # noqa: E402

SEED = "range_fine_share_five_taps"


def build(case):
    share_range(case, [1, 2, 3, 2, 1], "fine_share_k5", (((20, 25), (60, 40)), ((60, 32), (36, 25))))
