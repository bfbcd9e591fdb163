import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import auto, read_frame, shift_counts  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from lrp_model.sequencer import LFSR_SEED, Limiter, frame_slots  # noqa: E402

SEED = "adapt_safety_cap400_dither96"
CAP = 400
FRAMES = 14
SHIFT_MAX = 3
ZERO_FRAME = 10  # fires only slots 121 to 124, so count[3] is 0 and count[0] is 4


def schedule(profile):
    """count[0] to count[7] of each frame, with frames back to back from the first boundary."""
    limiter = Limiter(-rm.SAFETY_WINDOW, CAP)
    state = LFSR_SEED
    boundary = 0
    counts = []
    for _ in range(FRAMES):
        slots, boundary, state = frame_slots(boundary, profile, state)
        fired = []
        for n, cycle in enumerate(slots):
            if limiter.permits(cycle):
                limiter.fire(cycle)
                fired.append(n)
        counts.append(shift_counts(fired))
    return counts


def build(case):
    case.targets = ["drops"]
    case.cover = ["suppressed", "zero_shot_frame"]
    case.plusargs["max_cycles"] = 3000000
    # 125 shots is no multiple of 2, 4 or 8, and ceil(125 / 8) is the 16 that SHIFT_MAX 3 needs
    plain = base_profile(shots=125, period_cyc=242, dither_amplitude=96, spad_off=100, tdc_bound=20, bin_shift=1,
                         gate_end=2048, range_end=2048, kernel=0)
    profile = auto(plain, SHIFT_MAX, conf_high=64, int_low=8, int_high=32)
    counts = schedule(profile)
    assert counts[ZERO_FRAME][0] > 0 and counts[ZERO_FRAME][SHIFT_MAX] == 0
    assert any(0 < c[0] < profile.shots and c[SHIFT_MAX] for c in counts)

    case.startup()
    case.write(rm.SAFETY_CAP, CAP)
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_shots([channel % 4 for channel in range(64)])
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # returns of several strengths, so that the shifts move while frames are whole
    targets = {channel: [(300 + 20 * channel, (0.3, 1.0, 3.0, 6.0)[channel // 16])] for channel in range(64)}
    case.scene(range(FRAMES + 2), profile, Scene(ambient=0.0005, targets=targets))
    for frame in range(1, FRAMES + 1):
        case.wait_frames(frame)
        read_frame(case)
    case.finish()
