import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_zeros import (GROUP_BINS, ID_PACKED, PACKED_MAX_BEATS, packed_length, preload,  # noqa: E402
                          read_frame_shifts, read_last_dump, setup_packed, strobe_plusargs)
from lrp_model import regmap as rm  # noqa: E402

SEED = "packed_worst_every_group_full_width"
FRAMES = 2  # one on each preloaded buffer


def worst_histogram(rng):
    """Every group holds a saturated bin, so every group is 16 bits wide. Channel 0 is saturated
    throughout, and the other bins are random counts."""
    hist = rng.integers(0, 0x10000, size=(64, 1024), dtype=np.int64)
    groups = hist.reshape(64, -1, GROUP_BINS)
    where = rng.integers(0, GROUP_BINS, size=groups.shape[:2])
    for channel in range(64):
        groups[channel, np.arange(groups.shape[1]), where[channel]] = 0xFFFF
    hist[0, :] = 0xFFFF
    return hist


def build(case):
    case.targets = ["drops"]
    strobe_plusargs(case)
    profile = base_profile(dump_interval=1)
    hist = worst_histogram(case.rng)
    if packed_length(hist) != PACKED_MAX_BEATS:
        raise ValueError(f"{case.name}: the preload packs to {packed_length(hist)} beats")

    case.startup()
    case.read(rm.ID, ID_PACKED, 0xFFFFFFFF)
    preload(case, hist)
    case.program_kernel(0, [1, 2, 1], 1)
    setup_packed(case)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # no events, so each preloaded frame dumps the preload alone
    case.scene(range(FRAMES + 3), profile, Scene(ambient=0.0, targets={}))
    for frame in range(FRAMES):
        case.wait_frames(frame + 1)
        case.read_last_frame()
        read_frame_shifts(case, [0] * 64)
        read_last_dump(case, frame, 1, True, PACKED_MAX_BEATS, shifts=[0] * 64)
    case.finish()
