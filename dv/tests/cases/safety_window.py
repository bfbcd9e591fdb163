import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.casefiles import Observations  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from lrp_model.replay import RELEASE_DELAY  # noqa: E402

SEED = "safety_window_cap1_slots333"
PERIOD = 333
SHOTS = 2010  # one frame holds the first fire after release and the slot one window later
GAP_SLOTS = -(-rm.SAFETY_WINDOW // PERIOD)  # 1,002 slots, 333,666 cycles


def build(case):
    case.targets = ["drops"]
    case.cover = ["suppressed"]
    case.plusargs["max_cycles"] = 800000
    profile = base_profile(shots=SHOTS, period_cyc=PERIOD, dither_enable=0, dither_amplitude=0, spad_off=200,
                           tdc_bound=40)

    # cap and frame set up while the limiter still refuses every trigger after release
    case.read(rm.ID, rm.ID_VALUE, 0xFFFFFFFF)
    case.write(rm.SAFETY_CAP, 1)
    case.read(rm.SAFETY_CAP, 1, 0xFFFFFFFF)
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # one frame, ENABLE cleared once it has started
    targets = {channel: [(1000 + 50 * channel, 1.0)] for channel in range(64)}
    case.scene([0], profile, Scene(ambient=0.0002, targets=targets), shots=2)
    case.wait_sync(8)
    case.enable(False)
    case.wait_frames(1)
    case.read_last_frame()
    case.read(rm.LF_SHOTS, 2 | (SHOTS - 2) << 16, 0xFFFFFFFF)
    case.finish()


# WINDOW JUDGE
# Run as a script on the case folder after the checker
def main(argv):
    """Exactly two triggers: the first slot at or after R + window, and the first slot at or after one
    window past it, so the slot 333,333 cycles after the first was refused."""
    if len(argv) != 2:
        print("usage: safety_window.py <case_dir>")
        return 2
    obs = Observations(argv[1])
    release = obs.resets[0][1] + RELEASE_DELAY
    failures = []
    if len(obs.syncs) != 1:
        failures.append(f"{len(obs.syncs)} frames started, expected 1")
    if len(obs.triggers) != 2:
        failures.append(f"{len(obs.triggers)} triggers at {obs.triggers[:4]}, expected 2")
    if not failures:
        boundary = obs.syncs[0]
        first, second = obs.triggers
        earliest = boundary + PERIOD * -(-(release + rm.SAFETY_WINDOW - boundary) // PERIOD)
        if first != earliest:
            failures.append(f"first trigger at {first}, expected the first slot at or after R + "
                            f"{rm.SAFETY_WINDOW} (R {release}), {earliest}")
        if second - first != GAP_SLOTS * PERIOD:
            failures.append(f"triggers {second - first} cycles apart, expected {GAP_SLOTS * PERIOD}")
    for failure in failures:
        print(f"FAIL safety_window: {failure}")
    if failures:
        return 1
    print(f"PASS safety_window triggers at {first} and {second}, {second - first} cycles apart")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
