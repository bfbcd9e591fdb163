from lrp_model.gen import base_profile

SEED = "zero_drop_wall_all_channels_bin300"
EVENTS = 100000
PER_SHOT = 2496  # 39 events on every channel
DELAY = 2400  # bin 300 at bin_shift 3


def build(case):
    case.targets = ["drops"]
    profile = base_profile(shots=22, period_cyc=800, dither_enable=0, dither_amplitude=0, spad_off=600,
                           tdc_bound=80)
    close = profile.spad_off + profile.tdc_bound

    case.startup()
    case.program_kernel(0, [1], 0)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    shots = -(-EVENTS // PER_SHOT)
    for index in range(shots):
        frame, ordinal = divmod(index, profile.shots)
        events = [(n % 64, DELAY) for n in range(PER_SHOT)]
        case.shot_events(frame, ordinal, 0, events, close)

    frames = -(-shots // profile.shots)
    for frame in range(1, frames + 1):
        case.wait_frames(frame)
        case.read_last_frame()
    case.finish()
