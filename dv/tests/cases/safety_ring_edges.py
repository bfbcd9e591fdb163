import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.casefiles import Observations  # noqa: E402
from lrp_model.gen import base_profile  # noqa: E402
from lrp_model.sequencer import LFSR_SEED, Limiter, frame_slots  # noqa: E402

SEED = "safety_ring_edges_cap1024"
CAP = 1024  # the reset value, so the ring is full whenever the cap binds
PERIOD = 200
AMPLITUDE = 76
SHOTS = 2708  # the frame ends with the last fire before the second run of refusals
RESUME_SHOTS = 150
REFUSED_EDGE = 1713  # slot 333,499 cycles after the fire that binds it, refused
FIRED_EDGE = 1900  # slot 333,500 cycles after the fire that binds it, fired

# The second frame starts about 2^20 cycles after the last fire of the first, while every entry
# of the ring is between 2^20 and 2^20 + 333,499 cycles old. A ring that keeps fire times modulo
# 2^19 or 2^20 would see them all inside the window and refuse.
ALIAS = 1 << 20
RESUME_AFTER_LAST_FIRE = ALIAS + 40000
PROCESSING_CYCLES = 18000  # last slot to the trailer, about
ALIAS_MARGIN = 120000  # the ring's entries span about 205,000 cycles, so a later resume sees fewer


def profile_of(shots):
    return base_profile(shots=shots, period_cyc=PERIOD, dither_enable=1, dither_amplitude=AMPLITUDE, spad_on=2,
                        spad_off=60, tdc_bound=40)


def limiter_run(slots, window, cap=CAP):
    """Fired flags of a slot train under a limiter of the given window, from an empty window."""
    limiter = Limiter(slots[0] - window, cap, window)
    flags = []
    for slot in slots:
        flags.append(limiter.permits(slot))
        if flags[-1]:
            limiter.fire(slot)
    return flags


def first_frame_slots():
    slots, _, _ = frame_slots(0, profile_of(SHOTS), LFSR_SEED)
    return slots


def binding_gap(slots, flags, index):
    """Cycles from the CAP-th latest fire before slot `index` to that slot."""
    fires = [slot for slot, fired in zip(slots[:index], flags[:index]) if fired]
    return slots[index] - fires[-CAP]


def check_train():
    """The train reaches both edges, and a window one cycle shorter or longer fires other slots."""
    slots = first_frame_slots()
    flags = limiter_run(slots, rm.SAFETY_WINDOW)
    assert not flags[REFUSED_EDGE] and binding_gap(slots, flags, REFUSED_EDGE) == rm.SAFETY_WINDOW - 1
    assert flags[FIRED_EDGE] and binding_gap(slots, flags, FIRED_EDGE) == rm.SAFETY_WINDOW
    assert flags[-1]
    for window in (rm.SAFETY_WINDOW - 1, rm.SAFETY_WINDOW + 1):
        assert limiter_run(slots, window) != flags, window
    return slots, flags


def build(case):
    check_train()
    case.targets = ["drops"]
    case.cover = ["suppressed"]
    case.plusargs["max_cycles"] = 2400000

    case.startup()
    case.read(rm.SAFETY_CAP, CAP, 0xFFFFFFFF)
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_profile(profile_of(SHOTS))
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # one long frame, with no events but the markers
    case.wait_sync(8)
    case.enable(False)
    case.wait_frames(1)
    case.read_last_frame()

    # a short frame once the ring's entries are about 2^20 cycles old
    case.program_profile(profile_of(RESUME_SHOTS))
    case.commit(reason=0, cfg_id=2)
    case.idle(RESUME_AFTER_LAST_FIRE - PROCESSING_CYCLES)
    case.enable()
    case.wait_sync(8)
    case.enable(False)
    case.wait_frames(2)
    case.read_last_frame()
    case.finish()


# EDGE JUDGE
# Run as a script on the case folder after the checker
def main(argv):
    """The first frame fired exactly the model's slots, with the two edge slots at 333,499 and 333,500
    cycles after the fires that bound them, and the second frame, started while the ring's entries
    were 2^20 to 2^20 + 333,499 cycles old, fired every slot."""
    if len(argv) != 2:
        print("usage: safety_ring_edges.py <case_dir>")
        return 2
    obs = Observations(argv[1])
    failures = []
    if len(obs.syncs) != 2:
        print(f"FAIL safety_ring_edges: {len(obs.syncs)} frames started, expected 2")
        return 1
    slots, flags = check_train()
    first = [obs.syncs[0] + slot for slot, fired in zip(slots, flags) if fired]
    seen_first = [t for t in obs.triggers if t < obs.syncs[1]]
    seen_second = [t for t in obs.triggers if t >= obs.syncs[1]]
    if seen_first != first:
        extra = sorted(set(seen_first) - set(first))[:4]
        missing = sorted(set(first) - set(seen_first))[:4]
        failures.append(f"first frame fired {len(seen_first)} shots, expected {len(first)} (extra {extra}, "
                        f"missing {missing})")
    else:
        refused = obs.syncs[0] + slots[REFUSED_EDGE]
        fired = obs.syncs[0] + slots[FIRED_EDGE]
        before_refused = [t for t in seen_first if t < refused]
        before_fired = [t for t in seen_first if t < fired]
        if refused - before_refused[-CAP] != rm.SAFETY_WINDOW - 1 or refused in seen_first:
            failures.append(f"slot at {refused} not refused 333,499 cycles after the fire that binds it")
        if fired - before_fired[-CAP] != rm.SAFETY_WINDOW or fired not in seen_first:
            failures.append(f"slot at {fired} not fired 333,500 cycles after the fire that binds it")
    if seen_first and seen_second:
        age = seen_second[0] - seen_first[-1]
        if not ALIAS <= age <= ALIAS + ALIAS_MARGIN:
            failures.append(f"second frame starts {age} cycles after the last fire, outside the aimed "
                            f"{ALIAS} to {ALIAS + ALIAS_MARGIN}")
    if len(seen_second) != RESUME_SHOTS:
        failures.append(f"second frame fired {len(seen_second)} of its {RESUME_SHOTS} slots")
    for failure in failures:
        print(f"FAIL safety_ring_edges: {failure}")
    if failures:
        return 1
    print(f"PASS safety_ring_edges {len(seen_first)} and {len(seen_second)} fires, edges at "
          f"{obs.syncs[0] + slots[REFUSED_EDGE]} and {obs.syncs[0] + slots[FIRED_EDGE]}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
