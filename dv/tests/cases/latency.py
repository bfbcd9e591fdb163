from lrp_model.gen import Scene, base_profile

SEED = "latency_four_echoes_every_channel"
FRAMES = 3


def build(case):
    case.targets = ["latency", "drops"]
    profile = base_profile(nms_radius=1)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(800 + 1500 * n + 5 * channel, 1.5) for n in range(5)] for channel in range(64)}
    case.scene(range(FRAMES + 2), profile, Scene(ambient=0.0002, targets=targets))

    case.wait_frames(FRAMES)
    case.read_last_frame()
    case.finish()
