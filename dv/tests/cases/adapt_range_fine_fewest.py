import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import adapt_range_fine  # noqa: E402

SEED = "adapt_range_manual_shifts_fine_pileup_fewest_selected"
SHOTS = 128  # 16 selected slots at shift 3, the fewest that validation accepts at that SHIFT_MAX


def build(case):
    adapt_range_fine.build(case, shots=SHOTS)
