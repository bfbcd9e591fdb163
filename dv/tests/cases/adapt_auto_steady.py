import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import SPIKE_KERNEL, ChannelScene, auto, expect_state, fill, read_frame  # noqa: E402
from lrp_model.gen import base_profile  # noqa: E402

SEED = "adapt_auto_steady_scene"
FRAMES = 16
SETTLED = 8  # three applies, two frames apart, end by frame 6
SHOTS = 128
SHIFT_MAX = 3
AMBIENT = 0.02 / (8 * SHOTS)  # counts per bin and frame at shift 0, per tick and shot

# channel groups: photons per shot of one return (0 for none), seed, settled shift, ambient on
# With a single tap and no spread, echo 0's intensity is about photons * 128 >> s, and each settled
# shift keeps it at least four standard deviations inside the marks 40 and 160.
GROUPS = (
    (range(0, 2), 540.0, 0, 3, True),  # saturates at shift 0, rises on intensity after
    (range(2, 10), 10.0, 0, 3, True),
    (range(10, 18), 3.5, 0, 2, True),  # 448, 224, 112
    (range(18, 26), 1.75, 0, 1, True),  # 224, 112
    (range(26, 34), 0.75, 0, 0, True),  # 96
    (range(34, 42), 0.15, 3, 0, True),  # weak, from SHIFT_MAX back to 0
    (range(42, 50), 0.0, None, 0, True),  # dark sky, seeds 0 to 3
    (range(50, 54), 0.0, None, 0, False),  # no ambient, stray counts only
    (range(54, 64), 7.0, 0, 3, True),  # 896, 448, 224, 112 at SHIFT_MAX
)
STRAY = range(50, 54)


def stray(frame, ordinal):
    """Two counts on one delay and one alone in slot 0 of each frame, clear of the ambient window."""
    if ordinal != 0:
        return []
    return [(c, 2000 + 40 * frame + 8 * c) for c in STRAY] * 2 + [(c, 5000 + 16 * c) for c in STRAY]


def build(case):
    case.targets = ["drops"]
    case.plusargs["max_cycles"] = 3000000
    profile = auto(base_profile(shots=SHOTS, period_cyc=420, threshold_k=64), SHIFT_MAX)

    seeds = [0] * 64
    settled = [0] * 64
    ambient = {}
    targets = {}
    for channels, photons, seed, final, lit in GROUPS:
        for c in channels:
            seeds[c] = (c % 4) if seed is None else seed
            settled[c] = final
            if lit:
                ambient[c] = AMBIENT
            if photons:
                targets[c] = [(400 if photons > 100 else 1000 + 80 * c, photons)]

    case.startup()
    case.program_kernel(0, SPIKE_KERNEL, 0)
    case.program_shots(seeds)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    fill(case, range(FRAMES + 2), profile, ChannelScene(ambient, targets), extras=stray)
    # channels whose seed is their settled shift never move, the stray channel seeded at 0 included
    steady = [c for c in range(64) if seeds[c] == settled[c]]
    for frame in range(1, FRAMES + 1):
        case.wait_frames(frame)
        read_frame(case, profiles="")
        expect_state(case, settled, channels=range(64) if frame >= SETTLED else steady)
    case.finish()
