from lrp_model import regmap as rm
from lrp_model.gen import RELEASE_IDLE, Scene, base_profile

SEED = "reset_mid_traffic"


def configure(case, profile):
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)


def build(case):
    case.targets = ["drops"]
    case.cover = ["reset"]
    profile = base_profile()
    targets = {channel: [(1200 + 25 * channel, 1.2)] for channel in range(64)}

    case.startup()
    configure(case, profile)
    case.enable()
    case.scene(range(6), profile, Scene(ambient=0.0005, targets=targets))
    case.wait_frames(1)
    case.idle(6000)

    # reset in the middle of a frame with events in flight, then an access in the first cycle after it
    case.reset(7)
    case.read(rm.ID, rm.ID_VALUE, 0xFFFFFFFF)
    case.read(rm.CTRL, 0, 0xFFFFFFFF)
    case.read(rm.FRAMES_STARTED, 0, 0xFFFFFFFF)
    case.read(rm.SAFETY_CAP, 0x400, 0xFFFFFFFF)
    case.read(rm.COMMIT_STATUS, 0, 0xFFFFFFFF)
    case.idle(RELEASE_IDLE)
    configure(case, profile)
    case.enable()
    case.scene(range(4), profile, Scene(ambient=0.0005, targets=targets))
    case.wait_frames(2)
    case.read_last_frame()
    case.finish()
