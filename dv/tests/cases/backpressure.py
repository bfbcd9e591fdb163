from lrp_model.gen import Scene, base_profile

SEED = "backpressure_tready_20pct"
FRAMES = 5


def build(case):
    case.targets = ["drops"]
    case.plusargs["tready_pct"] = 20
    profile = base_profile(nms_radius=1, threshold_k=48)

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(800 + 1500 * n + 5 * channel, 1.5) for n in range(5)] for channel in range(64)}
    case.scene(range(FRAMES + 3), profile, Scene(ambient=0.0003, targets=targets))

    for frame in range(1, FRAMES + 1):
        case.wait_frames(frame)
        case.read_last_frame()
    case.finish()
