from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "zoom_offsets_both_signs_and_extremes"
FRAMES = 14
OFFSETS = (300 * 64, -300 * 64, 32767, -32768)  # 1/64 tick, channel modulo 4


def target_delays(rng, channel):
    """Two returns at least 1,200 ticks apart. Every fourth channel has one near each end of the range,
    so that the reported distance clamps at zero and the window start clamps at the range end."""
    if channel % 4 == 3:
        return [float(rng.uniform(300, 450)), float(rng.uniform(7750, 7950))]
    while True:
        first, second = sorted(float(d) for d in rng.uniform(400, 7800, size=2))
        if second - first > 1200:
            return [first, second]


def build(case):
    case.targets = ["drops"]
    case.cover = ["zoom_windows", "zoom_tracks_hold"]
    profile = base_profile(zoom=1, manual=0, zoom_shift=0, miss_limit=2, threshold_k=96)

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_offsets([OFFSETS[channel % 4] for channel in range(64)])
    case.write(rm.MODE, 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    delays = {channel: target_delays(case.rng, channel) for channel in range(64)}
    case.zoom_targets = delays
    targets = {channel: [(delay, 2.0) for delay in row] for channel, row in delays.items()}
    case.scene(range(FRAMES + 2), profile, Scene(ambient=0.0002, targets=targets, sigma_ticks=4.0))

    for frame in range(2, FRAMES + 1, 4):
        case.wait_frames(frame)
        case.read_last_frame()
    case.wait_frames(FRAMES)
    case.finish()
