from lrp_model.gen import Scene, base_profile

SEED = "coarse_basic_two_targets"
FRAMES = 4


def build(case):
    case.plusargs["x_init"] = 1
    case.targets = ["latency", "drops"]
    profile = base_profile()

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.read(0x008, 0x9, 0x9)
    case.enable()
    case.wait_id(1)

    targets = {}
    for channel in range(64):
        near = 600 + 37 * channel
        far = near + 2500 + 11 * channel
        targets[channel] = [(near, 1.5), (far, 0.8)]
    case.scene(range(FRAMES + 2), profile, Scene(ambient=0.0004, targets=targets))

    for frame in range(1, FRAMES + 1):
        case.wait_frames(frame)
        case.read_last_frame()
    case.finish()
