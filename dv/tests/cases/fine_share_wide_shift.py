import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fine_scenes import ShareScene, run_phase, shots_with_extras  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import base_profile  # noqa: E402
from lrp_model.process import out_of_window_span  # noqa: E402

SEED = "fine_share_zoom_shift_2_3"
FRAMES = 6  # per phase, half of them with each profile
GATE_END = 32767  # the largest accepted gate end
KERNEL = [1, 2, 3, 2, 1]

# (zoom shift, tau_f, shots, centroid) of profile A and B in each phase
PHASES = (
    ((3, 127, 40, 0), (2, 90, 25, 1)),
    ((3, 33, 32, 1), (2, 127, 36, 0)),
)

# Window 0 starts around each phase's tau_f << zoom_shift (1,016, 360, 264 and 508 ticks), so that the
# span is clipped at delay 0, just whole or whole, and window 1 always has a whole span.
FIRST_STARTS = (0, 1, 7, 263, 264, 265, 359, 360, 361, 507, 508, 509, 1015, 1016, 1017, 2000)
SECOND_START = 6200

# Out-of-window events per shot on the last two channels, beyond any dead time: at ZOOM_SHIFT 3 and
# tau_f 127 the dead-time corrected exposure S x U - N x Delta is negative on channel 63, and on
# channel 62 positive by less than a tenth of S x U with its ambient events.
FLOOD = {62: 22, 63: 30}
FLOOD_SPAN = (11000, 16000)


def profile_of(zoom_shift, fine_dead_time, shots, centroid):
    return base_profile(shots=shots, period_cyc=800, dither_enable=0, dither_amplitude=0, spad_off=682,
                        tdc_bound=100, bin_shift=5, gate_start=0, gate_end=GATE_END, range_end=GATE_END, zoom=1,
                        manual=1, zoom_shift=zoom_shift, kernel=1, nms_radius=4, threshold_k=96, fine_pileup=1,
                        fine_dead_time=fine_dead_time, centroid=centroid)


def layout():
    return tuple(((1, FIRST_STARTS[channel % 16]), (1, SECOND_START + 20 * (channel // 16))) for channel in range(64))


def scene_of(rng, windows, profile):
    """Ambient over the gate, a return in the first tau_f fine bins of each window, and a return in the
    span before each window that has one, a new draw per frame."""
    dead = profile.fine_dead_time << profile.zoom_shift
    ambient = {channel: float(rng.uniform(0.5, 2.5)) for channel in range(64)}
    targets = {}
    for channel in range(64):
        row = []
        for _, start in windows[channel]:
            row.append((start + float(rng.uniform(2, dead - 24)), float(rng.uniform(0.2, 0.6)),
                        int(rng.integers(1, 4)) << profile.zoom_shift))
            span = min(dead, start)
            if span:
                row.append((start - float(rng.uniform(1, span)), float(rng.uniform(0.2, 0.6)), 1))
        targets[channel] = row
    return ShareScene(ambient, targets, dead_ticks=dead)


def flood(rng):
    def extras(frame, ordinal):
        return [(channel, int(delay)) for channel, count in FLOOD.items()
                for delay in rng.integers(FLOOD_SPAN[0], FLOOD_SPAN[1], size=count)]
    return extras


def build(case):
    case.targets = ["drops"]
    case.plusargs["max_cycles"] = 2000000
    windows = layout()
    for phase in PHASES:
        for fields in phase:
            profile = profile_of(*fields)
            assert all(out_of_window_span(profile, row) >= 256 for row in windows)
    wide = profile_of(*PHASES[0][0])
    span = out_of_window_span(wide, windows[63])
    shots = wide.shots
    assert shots * span < shots * FLOOD[63] * (wide.fine_dead_time << wide.zoom_shift)
    assert shots * span > shots * FLOOD[62] * (wide.fine_dead_time << wide.zoom_shift)

    case.startup()
    case.program_kernel(1, KERNEL, len(KERNEL) // 2)
    case.program_windows(windows)
    case.write(rm.MODE, 2)
    following = 0
    for cfg_id, phase in enumerate(PHASES, start=1):
        profiles = [profile_of(*fields) for fields in phase]
        case.program_profile(profiles[0], "A")
        case.program_profile(profiles[1], "B")
        case.commit(reason=0, cfg_id=cfg_id)

        def fill(frames, first=following, profiles=profiles):
            # a new ID starts with profile A
            for frame in frames:
                profile = profiles[(frame - first) % 2]
                shots_with_extras(case, [frame], profile, scene_of(case.rng, windows, profile), flood(case.rng))

        following = run_phase(case, following, FRAMES, fill)
    case.finish()
