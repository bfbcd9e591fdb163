import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402
from spatial_scenes import GAUSS, spatial_profile  # noqa: E402

SEED = "spatial_alignment_zero_offsets_ticks_apart"
WALLS = (3200.0, 5200.0)  # physical distance in ticks, the same on every channel
FRACTIONS = (-32, 32, -31, 31, 0, 17, -17, 5)  # 1/64 tick, both halves included
EXTREMES = {0: 32767, 63: -32768}  # whole-tick parts of +512 and -512
PAIRS = 8
ERROR_LIMIT = 3.0  # ticks, any echo of a wall
MEAN_LIMIT = 1.5  # ticks, over every echo of a wall
HIST_BASE = 0x10000000


def offsets():
    """Checkerboard of +12 and -12 ticks, so that every edge neighbour sits 24 ticks from its centre."""
    table = []
    for channel in range(64):
        row, column = divmod(channel, 8)
        whole = 12 if (row + column) % 2 else -12
        table.append(EXTREMES.get(channel, whole * 64 + FRACTIONS[channel % len(FRACTIONS)]))
    return table


def range_edge_events(profile, start_time):
    """Events that alignment moves just inside and just outside the range on the extreme channels."""
    end = profile.range_end
    return [(0, start_time + end - 513), (0, start_time + end - 512), (0, start_time + end - 1),
            (63, start_time + 511), (63, start_time + 512), (63, start_time + 0)]


def build(case):
    case.targets = ["drops"]
    filtered = spatial_profile(GAUSS, dump_interval=3)
    unfiltered = spatial_profile(GAUSS, spatial=0)
    table = offsets()
    # a channel with offset o sees a wall at D ticks at raw delay D - o / 64
    targets = {channel: [(wall - table[channel] / 64, 3.0) for wall in WALLS] for channel in range(64)}
    case.zoom_targets = {channel: [delay for delay, _ in row] for channel, row in targets.items()}
    scene = Scene(ambient=0.0005, targets=targets)
    close = filtered.spad_off + filtered.tdc_bound
    for frame in range(2 * PAIRS + 3):
        for ordinal in range(filtered.shots):
            start_time, events = scene.shot(case.rng, filtered)
            events = sorted(events + range_edge_events(filtered, start_time), key=lambda item: item[1])
            case.shot_events(frame, ordinal, start_time, events, close)

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_offsets(table)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_CTRL, 1)
    case.program_mode(2, 8)
    case.program_profile(filtered)
    case.program_profile(unfiltered, "B")
    case.commit(reason=0, cfg_id=1)
    case.enable()
    # the counters of filtered frames (even) hold the events that alignment moved out of the range
    for frame in (3, 5, 8, 12, 2 * PAIRS):
        case.wait_frames(frame)
        case.read_last_frame()
    case.finish()


def judge(frames, case, verdict):
    """Every filtered channel's echo of each wall lies at the wall's physical distance. The unfiltered frames
    of the same events are the reference, whose single-channel noise is printed but not judged."""
    for profile_b, name in ((0, "filtered"), (1, "unfiltered")):
        errors = []
        missing = 0
        for frame in frames:
            if frame.profile_b != profile_b:
                continue
            for channel in range(64):
                distances = [p["distance"] / 64 for p in frame.points if p["channel"] == channel]
                for wall in WALLS:
                    if not distances:
                        missing += 1
                        continue
                    errors.append(min((d - wall for d in distances), key=abs))
        worst = max((abs(e) for e in errors), default=float("inf"))
        mean = sum(abs(e) for e in errors) / len(errors) if errors else float("inf")
        verdict.info(f"wall_distance {name} echoes {len(errors)} mean_error {mean:.3f} worst {worst:.3f} ticks, "
                     f"channels without a point {missing}")
        if profile_b:
            continue
        verdict.target("wall_distance_worst_filtered_ticks", f"{worst:.3f}", ERROR_LIMIT, worst <= ERROR_LIMIT)
        verdict.target("wall_distance_mean_filtered_ticks", f"{mean:.3f}", MEAN_LIMIT, mean <= MEAN_LIMIT)
        verdict.expect(missing == 0 and len(errors) >= 64 * len(WALLS) * 4,
                       f"{name}: {len(errors)} wall echoes judged, {missing} missing")
