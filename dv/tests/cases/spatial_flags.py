import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model.gen import Scene  # noqa: E402
from range_scenes import LONG_SHOT  # noqa: E402
from spatial_scenes import GAUSS, IDENTITY, neighbours, spatial_profile, start  # noqa: E402

SEED = "spatial_flags_identity_saturation_clamp"
SATURATED = 20  # 1,400 events per shot on one tick, past 0xFFFF in 48 shots
CLAMPED = 43  # 3 events per shot on one tick, more than the shots with pile-up correction
BLOCK = (45, 46, 47, 53, 54, 55, 61, 62, 63)  # 42 events per shot on one tick each
BLOCK_CENTRE = 54
CORNERS_ONLY = dict(weight_centre=16, weight_edge=0, weight_corner=1)
LOUDEST = dict(weight_centre=255, weight_edge=255, weight_corner=255)
PAIRS = 4  # frame pairs per phase
TICK = 4003


def bright_shots(case, frames, profile, scene):
    """Scene events with the bright bins added, the same events for both frames of a pair."""
    close = profile.spad_off + profile.tdc_bound
    for frame in frames:
        if frame % 2:
            continue
        for ordinal in range(profile.shots):
            start_time, events = scene.shot(case.rng, profile)
            events += [(SATURATED, start_time + TICK)] * 1400 + [(CLAMPED, start_time + TICK + 800)] * 3
            for channel in BLOCK:
                events += [(channel, start_time + TICK + 1600)] * 42
            events.sort(key=lambda item: item[1])
            for copy in (frame, frame + 1):
                case.shot_events(copy, ordinal, start_time, events, close)


def build(case):
    case.targets = ["drops"]
    case.cover = ["saturation"]
    case.plusargs["max_cycles"] = 6000000
    base = spatial_profile(IDENTITY, shots=48, period_cyc=833, dither_enable=0, dither_amplitude=0,
                           pileup_enable=1, dead_time=16, **LONG_SHOT)
    unfiltered = replace(base, spatial=0, weight_centre=0)
    targets = {channel: [(2000.0 + 10 * (channel % 8), 1.0), (6000.0, 0.7)] for channel in range(64)}
    # the SPAD stays dead for the correction's dead time, so only the planted bins clamp
    scene = Scene(ambient=0.0005, targets=targets, dead_ticks=base.dead_time << base.bin_shift)
    frames = 6 * PAIRS + 8
    bright_shots(case, range(frames), base, scene)

    # identity weights beside SPATIAL clear on the same events: A unfiltered, B filtered
    start(case, 2, 8, unfiltered, base)
    case.wait_frames(2 * PAIRS)
    case.read_last_frame()

    # every neighbour with Gaussian weights, then edges with zero weight, on the same events
    case.program_profile(replace(base, **GAUSS))
    case.program_profile(replace(base, **CORNERS_ONLY), "B")
    case.commit(reason=0, cfg_id=2)
    case.wait_id(2)
    case.wait_frames(case.trailers + 2 * PAIRS + 1)
    case.read_last_frame()

    # weights that saturate the filtered value of the block's centre without any saturated count
    case.program_profile(replace(base, pileup_enable=0, **LOUDEST))
    case.program_profile(replace(base, pileup_enable=0, **GAUSS), "B")
    case.commit(reason=0, cfg_id=3)
    case.wait_id(3)
    case.wait_frames(case.trailers + 2 * PAIRS + 1)
    case.read_last_frame()
    case.finish()


def flagged(frames, channel, flag):
    """(flagged, unflagged) point counts of a channel."""
    values = [point[flag] for frame in frames for point in frame.points if point["channel"] == channel]
    return sum(values), len(values) - sum(values)


def judge(frames, case, verdict):
    by_setting = {}
    for frame in frames:
        by_setting.setdefault((frame.cfg_id, frame.profile_b), []).append(frame)

    # identity weights give the records of SPATIAL clear, bit for bit, on the same events
    compared = differing = 0
    first = {frame.number: frame for frame in by_setting.get((1, 0), [])}
    for frame in by_setting.get((1, 1), []):
        twin = first.get(frame.number - 1)
        if twin is None:
            continue
        compared += 1
        if frame.words != twin.words:
            differing += 1
            verdict.expect(False, f"frame {frame.number} (identity weights) differs from frame {twin.number} "
                                  f"(SPATIAL clear): {len(frame.words)} against {len(twin.words)} points")
    points = sum(len(frame.words) for frame in by_setting.get((1, 1), []))
    verdict.info(f"identity_pairs {compared} points {points}")
    verdict.target("identity_frames_differing", differing, 0, compared >= 2 and points > 0 and differing == 0)

    # neighbour flags: from every neighbour with Gaussian weights, from corners only with a zero edge weight
    gauss, corners = by_setting.get((2, 0), []), by_setting.get((2, 1), [])
    own = {"saturated": {SATURATED}, "clamped": {SATURATED, CLAMPED, *BLOCK}}
    judged = 0
    for flag, sources in own.items():
        for channel in range(64):
            if channel in sources:
                continue
            around = [(other, edge) for other, edge in neighbours(channel, 8) if other in sources]
            for frames_of, weights, expected in ((gauss, "Gaussian", bool(around)),
                                                 (corners, "corner-only", any(not edge for _, edge in around))):
                seen, missing = flagged(frames_of, channel, flag)
                judged += 1
                verdict.expect((seen and not missing) if expected else (missing and not seen),
                               f"{weights} weights: channel {channel} has {seen} points with the {flag} flag and "
                               f"{missing} without, expected {'all' if expected else 'none'} flagged")
    verdict.info(f"neighbour_flag_checks {judged}")

    # the clamp of the filtered value flags the block's centre, which Gaussian weights do not
    seen, missing = flagged(by_setting.get((3, 0), []), BLOCK_CENTRE, "saturated")
    verdict.expect(seen and not missing, f"largest weights: channel {BLOCK_CENTRE} has {missing} points "
                                         f"without the saturated flag")
    seen, missing = flagged(by_setting.get((3, 1), []), BLOCK_CENTRE, "saturated")
    verdict.expect(missing and not seen, f"Gaussian weights: channel {BLOCK_CENTRE} has {seen} saturated points")
