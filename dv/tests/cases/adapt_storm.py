import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import ChannelScene, fewest_shots, fill, short_slot_profile  # noqa: E402
from commit_storm import FAULTS, disabled_channels, random_profile, setup  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402

SEED = "adapt_commit_storm_1000_random"
COMMITS = 1000
FRAMES = 40
SHOTS_MAX = 64  # events are drawn for this many shots of each frame
SPATIAL_FRAME = rm.PROCESSING_CYCLES + 9 * rm.SPATIAL_CHANNEL_CYCLES

ADAPT_FAULTS = FAULTS + (
    (rm.ADAPT_SHOTS, lambda p: replace(p, adapt=rm.ADAPT_MANUAL, shift_max=7, shots=min(p.shots, 1920))),
    (rm.ADAPT_MARKS, lambda p: replace(p, adapt=rm.ADAPT_AUTO, shift_max=0, int_high=4 * p.int_low - 1)),
    (rm.ADAPT_MARKS, lambda p: replace(p, adapt=rm.ADAPT_AUTO, shift_max=0, conf_high=p.threshold_k - 1)),
    # long enough for the filter's frame check at COLS 8
    (rm.SPATIAL_ADAPT, lambda p: replace(p, spatial=1, weight_centre=16, adapt=rm.ADAPT_MANUAL, shift_max=0,
                                         shots=max(p.shots, -(-SPATIAL_FRAME // p.min_period)))),
)


def random_adaptive(rng, zoom_allowed):
    """A valid profile of 400 to 520-cycle slots with random adaptive settings and enough shots."""
    profile = random_profile(rng, zoom_allowed)
    period = int(rng.integers(400, 521))
    amplitude = int(rng.integers(0, 17)) if profile.dither_enable else 0
    adapt = int(rng.integers(0, 3))
    shift_max = int(rng.integers(0, 3))
    shots = int(rng.integers(21, SHOTS_MAX + 1))
    if adapt:
        shots = max(shots, fewest_shots(shift_max))
    while shots * (period - amplitude) < rm.PROCESSING_CYCLES:
        shots += 1
    int_low = int(rng.integers(1, 200))
    return replace(profile, shots=min(shots, SHOTS_MAX), period_cyc=period, dither_amplitude=amplitude, adapt=adapt,
                   shift_max=shift_max, int_low=int_low, int_high=4 * int_low + int(rng.integers(0, 400)),
                   conf_high=int(rng.integers(profile.threshold_k, 256)))


def build(case):
    case.targets = ["ids", "drops"]
    case.notes = [f"{COMMITS} commits of the adaptive settings, one every 150 to 450 cycles under traffic"]
    case.plusargs["max_cycles"] = 3000000
    rng = case.rng
    profile = short_slot_profile()
    setup(case, profile, shots_table=True)

    ambient = {c: 0.0003 for c in range(64)}
    targets = {c: [(float(rng.uniform(500, 7500)), float(rng.uniform(0.3, 6.0)))] for c in range(64)}
    fill(case, range(FRAMES), replace(profile, shots=SHOTS_MAX), ChannelScene(ambient, targets, sigma_ticks=8.0))

    disabled = 0
    for number in range(COMMITS):
        mode = int(rng.integers(0, 3))
        a = random_adaptive(rng, mode != 0)
        b = random_adaptive(rng, True)
        case.write(rm.MODE, mode)
        fault = None
        if rng.random() < 0.15:
            fault = ADAPT_FAULTS[int(rng.integers(0, len(ADAPT_FAULTS)))]
            a = fault[1](a)
        case.program_profile(a, "A")
        if mode == 2:
            case.program_profile(b, "B")
        if number % 20 == 19:
            case.program_shots([int(rng.integers(0, 8)) for _ in range(64)])
        if fault is None:
            disabled |= disabled_channels(a, b, mode)
        case.commit(reason=0 if fault is None else fault[0])
        case.idle(int(rng.integers(150, 450)))
        if number % 100 == 99:
            case.read_last_frame()
            case.read_shift_shots()
            case.read_adapt_state("A")
            case.read_adapt_state("B")
    case.write(rm.MODE, 0)
    case.program_profile(profile)
    case.commit(reason=0)
    case.idle(40000)
    case.finish()

    # events of disabled channels, so that the block's own gate is tested under the storm
    case.deliberate(c for c in range(64) if disabled >> c & 1)
