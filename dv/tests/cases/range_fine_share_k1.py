import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fine_scenes import share_range  # noqa: E402

SEED = "range_fine_share_one_tap"


def build(case):
    share_range(case, [1], "fine_share_k1", (((44, 40), (20, 32)), ((28, 25), (60, 36))))
