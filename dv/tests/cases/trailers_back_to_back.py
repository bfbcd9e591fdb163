import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.casefiles import Observations  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from lrp_model.replay import BUFFER_FREE_DELAY  # noqa: E402

SEED = "trailers_back_to_back_900"
SHOTS = 20
PERIOD = 900
FRAME_CYCLES = SHOTS * PERIOD

# Frame 1 closes about two frames after the first boundary and is processed within 17,000 cycles,
# so both trailers wait some 3,500 cycles before the hold ends.
HOLD_CYCLES = 2 * FRAME_CYCLES + 20000


def build(case):
    case.targets = ["drops"]
    profile = base_profile(shots=SHOTS, period_cyc=PERIOD, dither_enable=0, dither_amplitude=0)

    case.startup()
    case.ready(0)
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()
    case.scene(range(5), profile, Scene(ambient=0.0, targets={}))

    # both trailers wait, and the third boundary is held
    case.wait_sync(8)
    case.read(rm.FRAMES_STARTED, 1, 0xFFFFFFFF)
    case.idle(HOLD_CYCLES)
    for addr in (rm.STATUS, rm.FRAMES_STARTED, rm.FRAMES_DONE, rm.HELD_CYCLES, rm.LF_NUMBER):
        case.read(addr)

    # then the sink takes every beat, so the two trailers leave in consecutive cycles
    case.ready(100)
    case.wait_frames(2)
    for addr in (rm.STATUS, rm.FRAMES_DONE, rm.FRAMES_STARTED, rm.HELD_CYCLES):
        case.read(addr)
    case.read_last_frame()
    case.read(rm.LF_NUMBER, 1, 0xFFFFFFFF)
    case.wait_frames(3)
    case.read_last_frame()
    case.finish()


# TRAILER JUDGE
# Run as a script on the case folder after the checker
def main(argv, name="trailers_back_to_back"):
    """The trailers of frames 0 and 1 were accepted in consecutive cycles, after the third boundary had
    come due, and that boundary came BUFFER_FREE_DELAY cycles after the first of them."""
    if len(argv) != 2:
        print(f"usage: {name}.py <case_dir>")
        return 2
    obs = Observations(argv[1])
    trailers = [cycle for cycle, _, last in obs.records if last]
    failures = []
    if len(trailers) < 3 or len(obs.syncs) < 3:
        failures.append(f"{len(trailers)} trailers and {len(obs.syncs)} boundaries, expected at least 3 of each")
    else:
        first, second = trailers[:2]
        due = obs.syncs[1] + FRAME_CYCLES
        if second != first + 1:
            failures.append(f"trailers of frames 0 and 1 accepted at {first} and {second}, not in consecutive "
                            f"cycles")
        if first <= due:
            failures.append(f"first trailer accepted at {first}, before the third boundary came due at {due}")
        if obs.syncs[2] != first + BUFFER_FREE_DELAY:
            failures.append(f"third boundary at {obs.syncs[2]}, expected {first + BUFFER_FREE_DELAY}")
    for failure in failures:
        print(f"FAIL {name}: {failure}")
    if failures:
        return 1
    print(f"PASS {name} trailers at {first} and {second}, held boundary at {obs.syncs[2]}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
