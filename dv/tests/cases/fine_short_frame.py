from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "fine_pileup_shortest_accepted_frame"
FRAMES = 10
SHOTS = 20
PERIOD = rm.PROCESSING_CYCLES // SHOTS  # shots times period exactly at the FRAME_SHORT limit


def build(case):
    case.targets = ["drops", "no_hold"]
    profile = base_profile(shots=SHOTS, period_cyc=PERIOD, dither_enable=0, dither_amplitude=0, zoom=1, manual=1,
                           zoom_shift=1, nms_radius=1, fine_pileup=1, fine_dead_time=127)
    assert profile.shots * profile.min_period == rm.PROCESSING_CYCLES

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    windows = [((1, 600 + 5 * channel), (1, 3000 + 5 * channel)) for channel in range(64)]
    case.program_windows(windows)
    case.write(rm.MODE, 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(start + 200 + 250 * n, 1.5) for _, start in windows[channel] for n in range(3)]
               for channel in range(64)}
    case.scene(range(FRAMES + 2), profile, Scene(ambient=0.0005, targets=targets, dead_ticks=254))

    # no hold at any boundary, seen in the status and the held-cycle count
    for frame in range(2, FRAMES + 1, 2):
        case.wait_frames(frame)
        case.read(rm.STATUS, 0, 0x4)
        case.read(rm.HELD_CYCLES, 0, 0xFFFFFFFF)
        case.read_last_frame()
    case.finish()
