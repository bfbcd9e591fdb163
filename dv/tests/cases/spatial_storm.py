import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from commit_storm import FAULTS, disabled_channels, random_profile, setup  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from spatial_scenes import processing_cycles  # noqa: E402

SEED = "spatial_commit_storm_1000_random"
COMMITS = 1000
FRAMES = 40
SPATIAL_FAULTS = FAULTS + ((rm.SPATIAL_WEIGHTS, lambda p: replace(p, spatial=1, weight_centre=0, weight_edge=0,
                                                                  weight_corner=0)),)


def random_spatial(rng, zoom_allowed):
    """A valid profile with random filter settings, long enough for the filter at COLS 8."""
    profile = random_profile(rng, zoom_allowed)
    shots = profile.shots
    while shots * profile.min_period < processing_cycles(8):
        shots += 1
    weights = [int(rng.integers(0, 256)) if rng.random() < 0.8 else 0 for _ in range(3)]
    if not any(weights):
        weights[0] = 16
    return replace(profile, shots=shots, spatial=int(rng.random() < 0.7),
                   spatial_gate=int(rng.integers(0, 256)) if rng.random() < 0.7 else 0,
                   weight_centre=weights[0], weight_edge=weights[1], weight_corner=weights[2])


def build(case):
    case.targets = ["ids", "drops"]
    case.notes = [f"{COMMITS} commits of the filter settings, one every 150 to 450 cycles under traffic"]
    case.plusargs["max_cycles"] = 3000000
    rng = case.rng
    profile = base_profile(shots=24)
    setup(case, profile, offsets=True)

    targets = {channel: [(float(rng.uniform(500, 7500)), 1.0)] for channel in range(64)}
    case.scene(range(FRAMES), replace(profile, shots=40), Scene(ambient=0.0003, targets=targets), shots=40)

    disabled = 0
    for number in range(COMMITS):
        mode = int(rng.integers(0, 3))
        cols = (1, 2, 4, 8)[int(rng.integers(0, 4))]
        a = random_spatial(rng, mode != 0)
        b = random_spatial(rng, True)
        case.program_mode(mode, cols)
        fault = None
        if rng.random() < 0.15:
            fault = SPATIAL_FAULTS[int(rng.integers(0, len(SPATIAL_FAULTS)))]
            a = fault[1](a)
        case.program_profile(a, "A")
        if mode == 2:
            case.program_profile(b, "B")
        if number % 50 == 49:
            case.program_offsets([int(rng.integers(-1600, 1600)) for _ in range(64)])
        if fault is None:
            disabled |= disabled_channels(a, b, mode)
        case.commit(reason=0 if fault is None else fault[0])
        case.idle(int(rng.integers(150, 450)))
        if number % 100 == 99:
            case.read_last_frame()
    case.program_mode(0, 8)
    case.program_profile(profile)
    case.commit(reason=0)
    case.idle(40000)
    case.finish()

    # events of disabled channels, so that the block's own gate is tested under the storm
    case.deliberate(c for c in range(64) if disabled >> c & 1)
