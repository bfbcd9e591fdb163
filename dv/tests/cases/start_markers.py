from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "start_markers_dropped_and_moved"
FRAMES = 4


def build(case):
    case.targets = ["drops"]
    profile = base_profile()
    close = profile.spad_off + profile.tdc_bound

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.write(rm.IRQ_ENABLE, 1 << 7)
    case.enable()

    targets = {channel: [(1500 + 30 * channel, 1.2)] for channel in range(64)}
    case.scene(range(FRAMES + 2), profile, Scene(ambient=0.0004, targets=targets))

    # dropped, late inside the window, after the close, early, and one marker between shots
    shots = case.epochs[case.epoch]["shots"]
    shots[(1, 2)]["marker"] = "drop"
    shots[(1, 5)]["marker"] = 40
    shots[(1, 8)]["marker"] = close + 20
    shots[(2, 4)]["raw"].append(("M", close + 60, 0, 0))
    shots[(2, 10)]["marker"] = 1
    shots[(3, 20)]["marker"] = "drop"

    for frame in range(1, FRAMES + 1):
        case.wait_frames(frame)
        case.read_last_frame()
    case.write(rm.COUNTER_CLEAR, 1)
    case.read(rm.STRAY_MARKERS, 0, 0xFFFFFFFF)
    case.read(rm.UNATTRIBUTED, 0, 0xFFFFFFFF)
    case.finish()
