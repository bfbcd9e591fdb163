import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import load_stream  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from lrp_model.sequencer import LFSR_SEED, frame_slots  # noqa: E402

SEED = "update_cycles_first_reads"
FRAMES = 11
CAP = 110  # five full frames and five slots of the sixth
CLEAR_PERIOD = 251
CLEAR_ROUNDS = 60
ALL_IRQS = 0x3FF


def schedule(profile, frame):
    """Boundary-to-next-boundary and boundary-to-close cycles of a frame, with no hold."""
    state = LFSR_SEED
    for _ in range(frame + 1):
        slots, following, state = frame_slots(0, profile, state)
    return following, slots[-1] + profile.spad_off + profile.tdc_bound


def clear_irqs(case):
    for _ in range(CLEAR_ROUNDS):
        case.write(rm.IRQ_STATUS, ALL_IRQS)
        case.idle(CLEAR_PERIOD)


def boundary_probe(case, profile, frame, delay):
    """Reads set up every other cycle from `delay` - 1 cycles after the boundary of `frame`. The
    script reaches the probe before the boundary of frame - 1, on which it aligns."""
    interval, _ = schedule(profile, frame - 1)
    case.wait_sync(interval + delay)
    for addr in (rm.FRAMES_STARTED, rm.FRAMES_STARTED, rm.ACTIVE_ID, rm.STATUS, rm.RUN_PROFILE + 4):
        case.read(addr)


def close_probe(case, profile, frame, delay):
    """Reads of STATUS set up every other cycle from `delay` - 1 cycles after the close of `frame`,
    aligned on its boundary."""
    _, close = schedule(profile, frame)
    case.wait_sync(close + delay)
    for _ in range(3):
        case.read(rm.STATUS)


def build(case):
    case.targets = ["drops"]
    case.cover = ["suppressed"]
    profile = base_profile()
    close = profile.spad_off + profile.tdc_bound

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.write(rm.IRQ_ENABLE, ALL_IRQS)
    case.enable()

    targets = {channel: [(1400 + 40 * channel, 1.2)] for channel in range(64)}
    case.scene(range(FRAMES + 2), profile, Scene(ambient=0.0004, targets=targets))
    shots = case.epochs[case.epoch]["shots"]
    # marker faults in frame 3, while the interrupts are cleared often
    shots[(3, 3)]["marker"] = "drop"
    shots[(3, 9)]["raw"].append(("M", close + 50, 0, 0))
    shots[(3, 6)]["marker"] = close + 20
    shots[(3, 14)]["marker"] = "drop"

    # after a trailer the next boundary is that of the frame after the following one
    case.wait_frames(1)
    boundary_probe(case, profile, 3, 1)
    clear_irqs(case)
    case.wait_frames(3)
    close_probe(case, profile, 4, 10)
    case.write(rm.SAFETY_CAP, CAP)
    clear_irqs(case)

    # a refused and an accepted commit, and a refused load, each while frames run
    case.write(rm.PROFILE_A + 0x04, 0)
    case.commit(reason=7, profile_bit=0)
    case.idle(CLEAR_PERIOD)
    case.write(rm.IRQ_STATUS, ALL_IRQS)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=2)
    case.idle(CLEAR_PERIOD)
    case.write(rm.IRQ_STATUS, ALL_IRQS)
    load_stream(case, 1, [(0, 1, 256)], [(1, 0, 0, 256, 2)])
    case.idle(CLEAR_PERIOD)
    case.write(rm.IRQ_STATUS, ALL_IRQS)

    case.wait_frames(6)
    boundary_probe(case, profile, 8, 2)
    clear_irqs(case)
    case.wait_frames(8)
    close_probe(case, profile, 9, 11)
    case.wait_frames(FRAMES - 1)
    case.read_last_frame()
    case.finish()
