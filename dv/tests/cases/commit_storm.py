from dataclasses import replace

from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "commit_storm_1000_random"
COMMITS = 1000
FRAMES = 40
KERNELS = ([1, 2, 3, 2, 1], [1, 1, 1, 1], [-1, 2, 4, 2, -1], [3])
CENTRES = (2, 1, 2, 0)


def random_profile(rng, zoom_allowed):
    """A valid profile that keeps the SPAD window, TDC bound and gate of the traffic."""
    shots = int(rng.integers(21, 31))
    period = int(rng.integers(820, 1000))
    dither = int(rng.integers(0, 2))
    amplitude = int(rng.integers(0, 40)) if dither else 0
    while shots * (period - amplitude) < 17000:
        shots += 1
    return base_profile(
        bin_shift=int(rng.integers(3, 5)), zoom_shift=int(rng.integers(0, 3)), zoom=int(zoom_allowed and rng.integers(0, 2)),
        manual=1, miss_limit=int(rng.integers(0, 16)), shots=shots, period_cyc=period, dither_enable=dither,
        dither_amplitude=amplitude, channel_mask=int(rng.integers(1, 1 << 63)) << 1 | 1,
        ambient_start=int(rng.integers(800, 900)), ambient_length=int(rng.integers(16, 124)),
        pileup_enable=int(rng.integers(0, 2)), dead_time=int(rng.integers(0, 128)), kernel=int(rng.integers(0, 4)),
        threshold_k=int(rng.integers(16, 128)), nms_radius=int(rng.integers(1, 5)), centroid=int(rng.integers(0, 2)),
        dump_interval=int(rng.integers(0, 4)))


FAULTS = (
    (rm.GATE_RANGE, lambda p: replace(p, gate_start=p.gate_end)),
    (rm.SPAD_LATE, lambda p: replace(p, spad_on=p.spad_off)),
    (rm.DEAD_TIME, lambda p: replace(p, pileup_enable=1, dead_time=200)),
    (rm.ZERO_SHOTS, lambda p: replace(p, shots=0)),
    (rm.FIELD_RANGE, lambda p: replace(p, nms_radius=0)),
    (rm.FIELD_RANGE, lambda p: replace(p, ambient_length=0)),
)


def setup(case, profile, shots_table=False, offsets=False):
    """Kernels, windows, a random SHOTS table or random zero offsets when asked, then `profile`
    committed as ID 1 and ENABLE."""
    rng = case.rng
    case.startup()
    for index, taps in enumerate(KERNELS):
        case.program_kernel(index, taps, CENTRES[index])
    windows = [((1, int(rng.integers(0, 2000))), (int(rng.integers(0, 2)), int(rng.integers(2000, 4000))))
               for _ in range(64)]
    case.program_windows(windows)
    if shots_table:
        case.program_shots([int(rng.integers(0, 8)) for _ in range(64)])
    if offsets:
        case.program_offsets([int(rng.integers(-1600, 1600)) for _ in range(64)])
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()


def disabled_channels(a, b, mode):
    """Channels that a commit of profiles a and b disables in the frames it runs, as a bit mask."""
    return ~a.channel_mask | (~b.channel_mask if mode == 2 else 0)


def build(case):
    case.targets = ["ids", "drops"]
    case.notes = [f"{COMMITS} commits, one every 150 to 450 cycles under traffic, over about 18 frames"]
    case.plusargs["max_cycles"] = 3000000
    rng = case.rng
    profile = base_profile()
    setup(case, profile)

    targets = {channel: [(float(rng.uniform(500, 7500)), 1.0)] for channel in range(64)}
    case.scene(range(FRAMES), replace(profile, shots=40), Scene(ambient=0.0003, targets=targets), shots=40)

    accepted = 1
    disabled = 0
    for number in range(COMMITS):
        mode = int(rng.integers(0, 3))
        a = random_profile(rng, mode != 0)
        b = random_profile(rng, True)
        case.write(rm.MODE, mode)
        fault = None
        if rng.random() < 0.15:
            fault = FAULTS[int(rng.integers(0, len(FAULTS)))]
            a = fault[1](a)
        case.program_profile(a, "A")
        if mode == 2:
            case.program_profile(b, "B")
        if fault is None:
            accepted += 1
            disabled |= disabled_channels(a, b, mode)
            case.commit(reason=0)
        else:
            case.commit(reason=fault[0])
        case.idle(int(rng.integers(150, 450)))
        if number % 100 == 99:
            case.read_last_frame()
    case.write(rm.MODE, 0)
    case.program_profile(profile)
    case.commit(reason=0)
    case.idle(40000)
    case.finish()

    # events of disabled channels, so that the block's own gate is tested under the storm
    case.deliberate(c for c in range(64) if disabled >> c & 1)
