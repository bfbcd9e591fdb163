import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import auto, fewest_shots, manual, read_frame  # noqa: E402
from fine_scenes import run_phase  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402

SEED = "adapt_fewest_shots_shift_max_7"
SHIFT_MAX = 7
SHOTS = fewest_shots(SHIFT_MAX)  # 1,921 slots, 16 of them selected at a shift of 7


def build(case):
    case.targets = ["drops", "ids"]
    case.plusargs["max_cycles"] = 4000000
    # 330-cycle slots stay under the cap of 1,024 shots per window, so no slot is suppressed
    plain = base_profile(shots=SHOTS, period_cyc=330, dither_enable=0, dither_amplitude=0, spad_off=250,
                         tdc_bound=40, bin_shift=2, gate_end=4096, range_end=4096, ambient_start=896,
                         ambient_length=128)
    assert rm.SAFETY_WINDOW // plain.period_cyc < 1024

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_shots([channel % 8 for channel in range(64)])
    case.program_profile(manual(replace(plain, shots=SHOTS - 1), SHIFT_MAX))
    case.commit(reason=rm.ADAPT_SHOTS)
    case.program_profile(manual(plain, SHIFT_MAX))
    case.commit(reason=0, cfg_id=1)

    # one return per channel, 16 counts at a shift of 7, and little ambient
    targets = {channel: [(600 + 50 * channel, 1.0)] for channel in range(64)}
    scene = Scene(ambient=0.00002, targets=targets)
    following = run_phase(case, 0, 1, lambda frames: case.scene(frames, plain, scene))
    read_frame(case)

    # AUTO at the same edge: a bright channel rises one step per apply
    case.program_profile(auto(plain, SHIFT_MAX, conf_high=64, int_low=4, int_high=16))
    case.commit(reason=0, cfg_id=2)
    following = run_phase(case, following, 2, lambda frames: case.scene(frames, plain, scene))
    read_frame(case)
    case.finish()
