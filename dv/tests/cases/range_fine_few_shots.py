import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fine_scenes import SHARE_PERIOD, ShareScene, run_phase, share_layout, share_profile  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402

SEED = "range_fine_few_shots_centroid"
KERNELS = {1: [1, 2, 3, 2, 1], 2: [1]}  # by kernel slot

# Of the shot counts 25 to 40, only these gave about 0.1% or more of centroid peaks past 1/64 bin
# under the limits at s_c = 0 when the model was swept against the float estimator. The peaks
# concerned were flat filtered tops of two lone counts, whose small rise rounds differently at each
# shot count.
SHOTS = (32, 35, 38, 39, 40)
DEAD_TIME_RANGE = (20, 60)
DRAWS = 2  # dead times drawn per kernel and shot count
PAIRS = 2  # per configuration, a parabolic frame and a centroid frame on the same shots
LABELS = {1: "fine_few_k5", 2: "fine_few_k1"}


def few_profile(kernel, fine_dead_time, shots, centroid):
    # threshold K of 4.0 in UQ4.4
    return share_profile(fine_dead_time, shots, centroid, kernel=kernel, tdc_bound=50, range_end=2048,
                         threshold_k=64)


def few_scene(rng, windows, fine_dead_time):
    """Ambient over the gate and a return of 0.2 to 0.6 photons per shot in the first tau_f ticks of each
    window, a new draw per frame pair."""
    ambient = {channel: float(rng.uniform(0.5, 2.5)) for channel in range(64)}
    targets = {}
    for channel in range(64):
        row = []
        for _, start in windows[channel]:
            photons = float(rng.uniform(0.2, 0.6))
            row.append((start + float(rng.uniform(3, fine_dead_time - 6)), float(1 - np.exp(-photons)),
                        int(rng.integers(1, 4))))
        targets[channel] = row
    return ShareScene(ambient, targets, dead_ticks=fine_dead_time)


def build(case):
    case.targets = ["range", "drops"]
    case.range_modes = [f"{label}_{method}" for label in LABELS.values() for method in ("parabolic", "centroid")]
    configurations = [(kernel, int(case.rng.integers(DEAD_TIME_RANGE[0], DEAD_TIME_RANGE[1] + 1)), shots)
                      for kernel in KERNELS for shots in SHOTS for _ in range(DRAWS)]
    frame_cycles = sum((2 * PAIRS + 1) * shots * SHARE_PERIOD for _, _, shots in configurations)
    case.plusargs["max_cycles"] = rm.SAFETY_WINDOW + 2 * frame_cycles
    windows = share_layout(case.rng, DEAD_TIME_RANGE[1])

    case.startup()
    for kernel, taps in KERNELS.items():
        case.program_kernel(kernel, taps, len(taps) // 2)
    case.program_windows(windows)
    case.write(rm.MODE, 2)
    following = 0
    for cfg_id, (kernel, fine_dead_time, shots) in enumerate(configurations, start=1):
        profiles = [few_profile(kernel, fine_dead_time, shots, centroid) for centroid in (0, 1)]
        case.program_profile(profiles[0], "A")
        case.program_profile(profiles[1], "B")
        case.commit(reason=0, cfg_id=cfg_id)

        def fill(frames, first=following, profiles=profiles, label=LABELS[kernel]):
            # a new ID starts with profile A, and the centroid frame after it replays its shots
            for frame in frames:
                profile = profiles[(frame - first) % 2]
                if not profile.centroid:
                    scene = few_scene(case.rng, windows, profile.fine_dead_time)
                    drawn = [scene.shot(case.rng, profile) for _ in range(profile.shots)]
                for ordinal, (start, events) in enumerate(drawn):
                    case.shot_events(frame, ordinal, start, events, profile.spad_off + profile.tdc_bound)
                case.scene_labels[frame] = f"{label}_{('parabolic', 'centroid')[profile.centroid]}"

        following = run_phase(case, following, 2 * PAIRS, fill)
    case.finish()
