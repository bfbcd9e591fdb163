import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecc_common as ecc  # noqa: E402
import spatial_latency  # noqa: E402

SEED = "ecc_spatial_latency_long_range_cols8"
FLIPPED_FRAMES = (1, 2)
PER_FRAME = 12


def build(case):
    # single flips in the FREE rows of two coarse frames, which the next frames on their buffers
    # correct without a cycle's delay to the points; the totals are read after the last frame
    for frame in FLIPPED_FRAMES:
        for bank, row in ecc.spread_rows(PER_FRAME, case.rng):
            stored_bit = int(case.rng.integers(0, ecc.STORED_BITS))
            ecc.flip(case, "trailer", frame, ecc.AFTER_TRAILER, frame % 2, bank, row, stored_bit)

    finish = case.finish

    def finish_with_totals():
        ecc.totals(case, ce=PER_FRAME * len(FLIPPED_FRAMES), ue=0, status=ecc.STATUS_CE)
        finish()

    case.finish = finish_with_totals
    spatial_latency.build(case)
