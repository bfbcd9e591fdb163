import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import manual, read_frame  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402
from range_scenes import NORMAL, coarse_profile, coarse_targets, start, tick_rate  # noqa: E402

SEED = "adapt_range_manual_shifts_plain"
FRAMES = 20
SHOTS = 64
SHIFT_MAX = 2
TABLE = [(0, 1, 2, 3, 0, 1, 2, 7)[channel % 8] for channel in range(64)]  # entries above 2 clamp to 2


def adapt_profiles(pileup=None):
    """Parabolic A and centroid B, 64 shots of 400 cycles, MANUAL shifts 0 to 2."""
    parabolic = coarse_profile(shots=SHOTS, period_cyc=400)
    centroid = replace(parabolic, centroid=1)
    if pileup:
        parabolic, centroid = pileup(parabolic), pileup(centroid)
    return manual(parabolic, SHIFT_MAX), manual(centroid, SHIFT_MAX)


def run(case, label, methods, pileup=None):
    case.targets = ["range", "drops"]
    case.range_modes = [label] + [f"{methods}_parabolic", f"{methods}_centroid"]
    case.plusargs["max_cycles"] = 3000000
    parabolic, centroid = adapt_profiles(pileup)
    # the ambient level is per bin of a channel that takes every slot
    scene = Scene(ambient=tick_rate(NORMAL, 1 << parabolic.bin_shift, SHOTS), targets=coarse_targets(case.rng))
    case.program_shots(TABLE)
    start(case, parabolic, centroid)
    case.scene(range(0, FRAMES + 4, 2), parabolic, scene, label=label)
    case.scene(range(1, FRAMES + 4, 2), centroid, scene, label=label)
    case.wait_frames(FRAMES)
    read_frame(case)
    case.finish()


def build(case):
    run(case, "adapt_plain", "plain")
