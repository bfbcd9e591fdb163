import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_range_plain import run  # noqa: E402
from range_scenes import pileup  # noqa: E402

SEED = "adapt_range_manual_shifts_pileup"


def build(case):
    run(case, "adapt_pileup", "pileup", pileup)
