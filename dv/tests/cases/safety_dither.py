from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "safety_dither_cap41_then_cap0"
CAP = 41  # two frames of 21 shots minus one, so the second frame loses its last slot
FRAMES = 24


def build(case):
    case.targets = ["drops"]
    case.cover = ["suppressed", "last_slot_refused", "zero_shot_frame"]
    case.plusargs["max_cycles"] = 6000000
    profile = base_profile(dither_amplitude=120, period_cyc=950)

    case.startup()
    case.write(rm.SAFETY_CAP, CAP)
    case.read(rm.SAFETY_CAP, CAP, 0xFFFFFFFF)
    case.write_error(rm.SAFETY_CAP, CAP + 1)
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(1000 + 50 * channel, 1.0)] for channel in range(64)}
    case.scene(range(FRAMES + 4), profile, Scene(ambient=0.0002, targets=targets))

    # the window slides past the first frame's shots about 19 frames later
    for frame in (2, 12, 20, FRAMES - 2):
        case.wait_frames(frame)
        case.read_last_frame()

    case.write(rm.SAFETY_CAP, 1 << 31)
    case.read(rm.SAFETY_CAP, 1 << 31, 0xFFFFFFFF)
    case.write_error(rm.SAFETY_CAP, 0)
    case.wait_frames(FRAMES)
    case.read_last_frame()
    case.finish()
