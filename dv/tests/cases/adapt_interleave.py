import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import ChannelScene, auto, expect_state, fill, manual, read_frame, short_slot_profile  # noqa: E402

SEED = "adapt_interleave_auto_a_manual_b"
FRAMES = 12


def build(case):
    case.targets = ["drops", "ids"]
    coarse = short_slot_profile(kernel=0, threshold_k=80)
    near = replace(coarse, bin_shift=2, gate_end=4096, range_end=4096, zoom=1, manual=1, zoom_shift=1, kernel=1)
    a_auto = auto(coarse, 2, conf_high=96, int_low=16, int_high=64)
    b_manual = manual(near, 1)
    b_auto = auto(near, 1, conf_high=80, int_low=8, int_high=40)

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_kernel(1, [1, 2, 1], 1)
    case.program_windows([((1, 300 + 20 * c), (c % 2, 2100)) for c in range(64)])
    case.program_shots([c % 3 for c in range(64)])
    case.program_mode(2, 8)
    case.program_profile(a_auto, "A")
    case.program_profile(b_manual, "B")
    case.commit(reason=0, cfg_id=1)
    case.enable()

    ambient = {c: 0.0003 for c in range(64)}
    targets = {c: [(700 + 30 * c, (0.2, 0.8, 3.0, 8.0)[c % 4]), (2400 + 20 * c, 1.0)] for c in range(64)}
    scene = ChannelScene(ambient, targets, sigma_ticks=6.0)
    fill(case, range(2 * FRAMES + 6), coarse, scene)

    # A in AUTO and B in MANUAL: B's table keeps its seed, min(SHOTS[c], 1)
    for frame in range(1, FRAMES + 1):
        case.wait_frames(frame)
        read_frame(case, profiles="AB")
        expect_state(case, [min(c % 3, 1) for c in range(64)], "B")

    # both in AUTO, each frame staging into its own profile's table
    case.program_profile(b_auto, "B")
    case.commit(reason=0, cfg_id=2)
    case.wait_id(2)
    first = case.trailers
    for frame in range(first + 1, first + FRAMES + 1):
        case.wait_frames(frame)
        read_frame(case, profiles="AB")
    case.finish()
