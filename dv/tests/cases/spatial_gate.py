import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model.gen import Scene  # noqa: E402
from range_scenes import LONG_SHOT  # noqa: E402
from spatial_scenes import GATE_TWO, GAUSS, neighbours, spatial_profile, start  # noqa: E402

SEED = "spatial_bright_sign_beside_sky"
SIGN = 27
SIGN_DELAY = 1604.0  # bin 200 at 8 ticks per bin
SIGN_COUNTS = 2000
SKY_LEVEL = 0.5  # counts per bin per frame
PAIRS = 6


def build(case):
    case.targets = ["drops", "false_echoes"]
    gate_off = spatial_profile(GAUSS, gate=0, **LONG_SHOT)
    gate_on = spatial_profile(GAUSS, gate=GATE_TWO, **LONG_SHOT)
    labels = {0: "gate_off", 1: "gate_on"}
    # a faint wall far from the sign on every channel keeps the rest of the grid in use
    targets = {channel: [(6000.0 + 3 * channel, 0.8)] for channel in range(64)}
    targets[SIGN].append((SIGN_DELAY, SIGN_COUNTS / gate_off.shots))
    case.zoom_targets = {channel: [delay for delay, _ in row] for channel, row in targets.items()}
    rate = SKY_LEVEL / ((1 << gate_off.bin_shift) * gate_off.shots)
    scene = Scene(ambient=rate, targets=targets, sigma_ticks=6.0)
    for frame in range(2 * PAIRS + 3):
        case.scene([frame], gate_off, scene, label=labels[frame % 2])

    start(case, 2, 8, gate_off, gate_on)
    case.wait_frames(PAIRS)
    case.read_last_frame()
    case.wait_frames(2 * PAIRS)
    case.read_last_frame()
    case.finish()


def judge(frames, case, verdict):
    """Points of the sign's neighbours at the sign's range: many with the gate off, none with it on."""
    beside = [channel for channel, _ in neighbours(SIGN, 8)]
    leaks = {0: 0, 1: 0}
    counted = {0: 0, 1: 0}
    for frame in frames:
        counted[frame.profile_b] += 1
        leaks[frame.profile_b] += sum(1 for point in frame.points if point["channel"] in beside
                                      and abs(point["distance"] / 64 - SIGN_DELAY) <= 32)
    verdict.info(f"sign_echoes_in_neighbours gate_off {leaks[0]} in {counted[0]} frames, gate_on {leaks[1]} "
                 f"in {counted[1]} frames")
    verdict.expect(counted[0] >= 2 and counted[1] >= 2, "too few frames of each gate setting")
    verdict.expect(leaks[0] >= len(beside) * counted[0] // 2,
                   f"gate off: only {leaks[0]} echoes of the sign in its neighbours, the stimulus does not leak")
    verdict.target("sign_echoes_in_neighbours_gate_on", leaks[1], 0, leaks[1] == 0)
