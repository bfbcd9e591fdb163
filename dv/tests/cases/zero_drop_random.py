from lrp_model.gen import base_profile

SEED = "zero_drop_uniform_bins"
EVENTS = 100000
PER_SHOT = 2500


def rated_profile():
    """Long SPAD window so that one shot carries 2,500 events at four per cycle."""
    return base_profile(shots=22, period_cyc=800, dither_enable=0, dither_amplitude=0, spad_off=600,
                        tdc_bound=80)


def build(case):
    case.targets = ["drops"]
    profile = rated_profile()
    close = profile.spad_off + profile.tdc_bound

    case.startup()
    case.program_kernel(0, [1], 0)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    shots = EVENTS // PER_SHOT
    for index in range(shots):
        frame, ordinal = divmod(index, profile.shots)
        channels = case.rng.integers(0, 64, size=PER_SHOT)
        delays = case.rng.integers(profile.gate_start, profile.gate_end, size=PER_SHOT)
        case.shot_events(frame, ordinal, 0, list(zip(channels.tolist(), delays.tolist())), close)

    frames = -(-shots // profile.shots)
    for frame in range(1, frames + 1):
        case.wait_frames(frame)
        case.read_last_frame()
    case.finish()
