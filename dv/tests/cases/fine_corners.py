import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fine_scenes import boundary_delays, run_phase, shots_with_extras  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from range_scenes import LONG_SHOT, ZOOM_KERNEL  # noqa: E402

SEED = "fine_pileup_corner_windows"
ZOOM_SHIFT = 1
WINDOW_TICKS = 512 << ZOOM_SHIFT

# window pairs by channel modulo 8
LAYOUTS = (
    ((1, 0), (1, 2000)),  # no span before window 0
    ((1, 100), (1, 3000)),  # span of window 0 clipped at delay 0 by the longer dead time
    ((1, 1500), (1, 1500 + WINDOW_TICKS)),  # abutting
    ((1, 1500), (1, 1900)),  # overlapping by 312 bins
    ((1, 2000), (1, 1600)),  # window 1 first, over the span of window 0
    ((0, 0), (1, 2500)),  # window 1 alone
    ((1, 4000), (0, 0)),  # window 0 alone
    ((1, 300), (1, 300 + WINDOW_TICKS)),
)

# few-shot frames run 30,000 cycles whatever the shot count
FEW_SHOTS = (1, 2, 3, 4)
FEW_SHOT_FRAME_CYCLES = 30000

# pre-window count past 16 bits: the low 16 bits alone would leave a live shot count
SATURATING_CHANNEL = 6
SATURATING_COUNT = 65540
SATURATION_WINDOWS = ((1, 4100), (1, 6200))
SATURATION_GATE_START = 3900  # the flood before it is gated and stays out of the ambient count

# eight events on one delay in every fourth shot, so that four lanes hit one pre-window count in a
# cycle, and a return where the share of that count leaves a few live shots and moves with each count
LANE_CHANNEL = 14
LANE_DELAY = 3850  # gated, so it stays out of the ambient count
LANE_RETURN = 4260


def corner_profile(**fields):
    return base_profile(**{**LONG_SHOT, "shots": 40, "dither_enable": 0, "dither_amplitude": 0, "zoom": 1,
                           "manual": 1, "zoom_shift": ZOOM_SHIFT, "kernel": 1, "nms_radius": 4, "threshold_k": 96,
                           "fine_pileup": 1, **fields})


def returns(windows):
    """A return just inside each valid window, where the pre-window share acts, and one further in."""
    row = []
    for valid, start in windows:
        if valid:
            row += [(start + 6, 1.5), (start + 700, 1.2)]
    return row


def build(case):
    case.targets = ["drops"]
    table = [LAYOUTS[channel % 8] for channel in range(64)]
    targets = {channel: returns(table[channel]) for channel in range(64)}
    short = corner_profile(fine_dead_time=1)
    long = corner_profile(fine_dead_time=127)

    case.startup()
    case.program_kernel(1, ZOOM_KERNEL, len(ZOOM_KERNEL) // 2)
    case.program_windows(table)

    # INTERLEAVE OF THE SHORTEST AND LONGEST FINE DEAD TIMES
    case.write(rm.MODE, 2)
    case.program_profile(short, "A")
    case.program_profile(long, "B")
    case.commit(reason=0, cfg_id=1)
    scenes = [Scene(ambient=0.002, targets=targets, dead_ticks=profile.fine_dead_time << ZOOM_SHIFT)
              for profile in (short, long)]

    def interleaved(frames):
        for frame in frames:
            profile = (short, long)[frame % 2]

            def extras(frame, ordinal, profile=profile):
                # boundary events in every shot on half the channels, so that P_w exceeds the shots
                return [(channel, delay) for channel in range(64) if channel % 16 < 8 or ordinal % 4 == 0
                        for delay in boundary_delays(profile, table[channel]) if delay >= 0]
            shots_with_extras(case, [frame], profile, scenes[frame % 2], extras)

    following = run_phase(case, 0, 6, interleaved)

    # FEW SHOTS
    case.write(rm.MODE, 1)
    cfg_id = 1
    for shots in FEW_SHOTS:
        profile = replace(long, shots=shots, period_cyc=FEW_SHOT_FRAME_CYCLES // shots)
        case.program_profile(profile)
        cfg_id += 1
        case.commit(reason=0, cfg_id=cfg_id)
        scene = Scene(ambient=0.004, targets=targets, dead_ticks=profile.fine_dead_time << ZOOM_SHIFT)
        following = run_phase(case, following, 1,
                              lambda frames, profile=profile, scene=scene:
                              shots_with_extras(case, frames, profile, scene, lambda frame, ordinal: []))

    # SATURATED PRE-WINDOW COUNT
    flooded = replace(long, shots=32, gate_start=SATURATION_GATE_START)
    case.program_windows([SATURATION_WINDOWS] * 64)
    case.program_profile(flooded)
    cfg_id += 1
    case.commit(reason=0, cfg_id=cfg_id)
    start = SATURATION_WINDOWS[0][1]
    span = flooded.fine_dead_time << ZOOM_SHIFT
    lit = [channel for channel in range(64) if channel != SATURATING_CHANNEL]
    flood_targets = {channel: returns(SATURATION_WINDOWS) for channel in lit}
    flood_targets[LANE_CHANNEL] = returns(SATURATION_WINDOWS[1:])
    scene = Scene(ambient=0.0005, targets=flood_targets, channels=lit)
    flood_delays = list(range(start - span, SATURATION_GATE_START))

    def flood(frame, ordinal):
        count = SATURATING_COUNT // flooded.shots + (ordinal < SATURATING_COUNT % flooded.shots)
        events = [(SATURATING_CHANNEL, flood_delays[n % len(flood_delays)]) for n in range(count)]
        # a weak return at the start of each window, which only a live shot count lets through
        events += [(SATURATING_CHANNEL, valid_start + 10 + ordinal % 5) for _, valid_start in SATURATION_WINDOWS]
        if ordinal % 4 == 0:
            events += [(LANE_CHANNEL, LANE_DELAY)] * 8
        return events + [(LANE_CHANNEL, LANE_RETURN + ordinal % 3)]

    run_phase(case, following, 1, lambda frames: shots_with_extras(case, frames, flooded, scene, flood))
    case.finish()
