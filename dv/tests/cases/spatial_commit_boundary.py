import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402
from spatial_scenes import GATE_TWO, GAUSS, PLAIN_SUM, spatial_profile, start  # noqa: E402

SEED = "spatial_commit_boundary_backpressure"
# (COLS, profile edit) of each commit: on, off, on at another COLS, COLS alone, weights, gate, off
EDITS = ((8, dict(spatial=1)), (8, dict(spatial=0)), (1, dict(spatial=1)), (4, dict()), (4, PLAIN_SUM),
         (2, dict(spatial_gate=GATE_TWO)), (2, dict(spatial=0)), (8, dict(spatial=1, **GAUSS)))
OFFSETS = (-1, 0, 1)


def build(case):
    case.targets = ["drops", "ids"]
    case.cover = ["commit_at_boundary"]
    case.plusargs["tready_pct"] = 30
    case.plusargs["max_cycles"] = 6000000
    profile = spatial_profile(GAUSS, spatial=0, dither_enable=0, dither_amplitude=0)
    length = profile.shots * profile.period_cyc  # frames are back to back without dither
    assert length >= 17000 + 9 * 256

    targets = {channel: [(1500 + 40 * channel, 1.2), (5200 - 30 * channel, 1.0)] for channel in range(64)}
    case.scene(range(3 * len(EDITS) + 8), profile, Scene(ambient=0.0005, targets=targets))

    start(case, 0, 8, profile)
    case.wait_frames(1)
    cfg_id = 1
    for number, (cols, edit) in enumerate(EDITS):
        offset = OFFSETS[number % len(OFFSETS)]
        cfg_id += 1
        profile = replace(profile, **edit)
        case.program_mode(0, cols)
        case.program_profile(profile)
        # the commit completes `offset` cycles from the boundary after the next one
        case.wait_sync(length + offset)
        case.commit()
        case.read(rm.COMMIT_STATUS, cfg_id << 8, 0xFF1F)
        case.read(rm.ACTIVE_ID)
        case.wait_frames(case.trailers + 2)
        case.read_last_frame()
    case.finish()
