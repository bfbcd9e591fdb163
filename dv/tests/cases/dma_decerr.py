import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dma_slverr  # noqa: E402

SEED = "dma_decerr_mid_first_dump"


def build(case):
    dma_slverr.build(case)
    case.plusargs.update({"bresp_decerr": 1, "bresp_err_beat": dma_slverr.BEATS_PER_DUMP // 3})
