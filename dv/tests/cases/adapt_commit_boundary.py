import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import ChannelScene, auto, fill, manual, read_frame, short_slot_profile  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402

SEED = "adapt_commit_boundary_backpressure"


def build(case):
    case.targets = ["drops", "ids"]
    case.cover = ["commit_at_boundary"]
    case.plusargs["tready_pct"] = 40
    case.plusargs["max_cycles"] = 3000000
    plain = short_slot_profile(dither_enable=0, dither_amplitude=0, kernel=0, threshold_k=80)
    length = plain.shots * plain.period_cyc  # frames are back to back without dither
    table = [c % 4 for c in range(64)]
    # each commit changes one of ADAPT, SHIFT_MAX, the marks or the SHOTS table
    steps = (
        (-1, manual(plain, 2), None),
        (0, auto(plain, 2, conf_high=96, int_low=16, int_high=64), None),
        (1, auto(plain, 1, conf_high=96, int_low=16, int_high=64), None),
        (-1, auto(plain, 1, conf_high=128, int_low=30, int_high=120), None),
        (0, auto(plain, 1, conf_high=128, int_low=30, int_high=120), [3 - c % 4 for c in range(64)]),
        (1, manual(plain, 2), [(c // 8) % 4 for c in range(64)]),
        (-1, plain, None),
        (0, auto(plain, 2, conf_high=96, int_low=16, int_high=64), None),
    )

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_shots(table)
    case.program_profile(plain)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    ambient = {c: 0.0003 for c in range(64)}
    targets = {c: [(1500 + 40 * c, (0.3, 1.0, 3.0, 7.0)[c % 4])] for c in range(64)}
    fill(case, range(2 * len(steps) + 10), plain, ChannelScene(ambient, targets, sigma_ticks=6.0))

    case.wait_frames(1)
    cfg_id = 1
    for offset, profile, shots in steps:
        cfg_id += 1
        if shots:
            case.program_shots(shots)
        case.program_profile(profile)
        # the commit completes `offset` cycles from the boundary after the next one
        case.wait_sync(length + offset)
        case.commit()
        case.read(rm.COMMIT_STATUS, cfg_id << 8, 0xFF1F)
        case.read(rm.ACTIVE_ID)
        case.read_adapt_state("A")
        case.wait_frames(case.trailers + 2)
        read_frame(case)
    case.finish()
