import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model.gen import Scene  # noqa: E402
from spatial_scenes import ALL_CHANNELS, GATE_TWO, GAUSS, PLAIN_SUM, spatial_profile, start  # noqa: E402

SEED = "spatial_grid_corners_edges_every_cols"
DISABLED = 27  # inside the grid at every COLS
FRAMES_PER_SETTING = 3
SETTINGS = ((8, GAUSS, 0), (4, PLAIN_SUM, GATE_TWO), (2, GAUSS, GATE_TWO), (1, PLAIN_SUM, 0), (1, GAUSS, GATE_TWO))
TWO_ECHO_FRAMES = 4


def two_echo_shots(case, frames, profile):
    """Every channel the same two returns at exact ticks, in bins b and b + 2 or b and b + 1, so the
    filtered histogram keeps their shape."""
    close = profile.spad_off + profile.tdc_bound
    for frame in frames:
        for ordinal in range(profile.shots):
            start_time = 10
            events = []
            for channel in range(64):
                first = 300 + 40 * (channel % 8)
                gap = 2 if channel < 32 else 1
                events += [(channel, start_time + 8 * first + 3)] * 3
                events += [(channel, start_time + 8 * (first + gap) + 3)] * 2
                events += [(channel, start_time + int(case.rng.integers(0, 8192)))]
            events.sort(key=lambda item: item[1])
            case.shot_events(frame, ordinal, start_time, events, close)


def build(case):
    case.targets = ["drops", "ids"]
    case.plusargs["max_cycles"] = 4000000
    mask = ALL_CHANNELS & ~(1 << DISABLED)
    cols, weights, gate = SETTINGS[0]
    profile = spatial_profile(weights, gate=gate, channel_mask=mask, nms_radius=2)

    # a wall on every channel, one return of its own, and a bright return on the grid's corner channels
    targets = {channel: [(2400.0, 1.0), (3600 + 45 * channel, 1.2)] for channel in range(64)}
    for corner in (0, 7, 56, 63, 3, 60):
        targets[corner].append((5800.0, 6.0))
    frames = FRAMES_PER_SETTING * len(SETTINGS) + 2
    case.scene(range(frames + 6), profile, Scene(ambient=0.001, targets=targets))

    start(case, 0, cols, profile)
    cfg_id = 1
    for cols, weights, gate in SETTINGS[1:]:
        case.wait_frames(case.trailers + FRAMES_PER_SETTING)
        case.read_last_frame()
        case.program_mode(0, cols)
        case.program_profile(replace(profile, spatial_gate=gate, **weights))
        cfg_id += 1
        case.commit(reason=0, cfg_id=cfg_id)
        case.wait_id(cfg_id)
    case.wait_frames(case.trailers + FRAMES_PER_SETTING)
    case.read_last_frame()

    # two echoes one bin apart and next to each other on filtered channels, radius 1
    case.program_mode(0, 8)
    case.program_kernel(1, [1], 0)
    case.program_profile(replace(profile, kernel=1, nms_radius=1, threshold_k=16, dither_enable=0, **GAUSS))
    cfg_id += 1
    case.commit(reason=0, cfg_id=cfg_id)
    first = case.trailers + 1
    two_echo_shots(case, range(first, first + TWO_ECHO_FRAMES + 4), profile)
    case.wait_id(cfg_id)
    case.wait_frames(case.trailers + TWO_ECHO_FRAMES)
    case.read_last_frame()
    case.finish()

    # events of the disabled channel, so that the block's own gate is tested
    case.deliberate([DISABLED])


def judge(frames, case, verdict):
    reported = sum(1 for frame in frames for point in frame.points if point["channel"] == DISABLED)
    verdict.target("points_of_disabled_channel", reported, 0, reported == 0)
    settings = {frame.cfg_id for frame in frames}
    verdict.expect(len(settings) == len(SETTINGS) + 1, f"frames ran {len(settings)} settings, expected "
                                                      f"{len(SETTINGS) + 1}")
    pairs = 0
    for frame in frames:
        if frame.cfg_id != len(SETTINGS) + 1:
            continue
        for channel in range(64):
            bins = sorted(point["distance"] >> 9 for point in frame.points if point["channel"] == channel)
            pairs += any(1 <= b - a <= 3 for a, b in zip(bins, bins[1:]))
    verdict.info(f"two_echo_channels {pairs}")
    verdict.expect(pairs > 0, "no filtered channel reported two echoes within three bins")
