from dataclasses import replace

from lrp_model import regmap as rm
from lrp_model.gen import Scene
from range_scenes import LONG_SHOT, ZOOM_KERNEL, ZOOM_SHIFT, zoom_profile

FINE_DEAD_TIME = 16  # fine bins, 32 ticks (4 ns)
DEAD_TICKS = FINE_DEAD_TIME << ZOOM_SHIFT
WINDOW_TICKS = 512 << ZOOM_SHIFT
FINE_SHOTS = 400
FINE_FRAMES = 10
GATE = dict(gate_start=300, gate_end=3200)  # both windows and 852 ticks out of window


def fine_profile(**fields):
    return zoom_profile(**{**LONG_SHOT, **GATE, "shots": FINE_SHOTS, "fine_pileup": 1,
                           "fine_dead_time": FINE_DEAD_TIME, **fields})


def photon_rate(counts_per_bin, shots, dead_ticks=DEAD_TICKS):
    """Photon rate per tick and shot that a SPAD with this dead time detects as `counts_per_bin` per fine
    bin and frame."""
    detected = counts_per_bin / ((1 << ZOOM_SHIFT) * shots)
    return detected / (1 - detected * dead_ticks)


def fine_layout(rng):
    """Two windows per channel inside the gate, two returns in each, well apart and inside."""
    windows = []
    delays = {}
    for channel in range(64):
        first = 500 + int(rng.integers(0, 200))
        second = first + WINDOW_TICKS + int(rng.integers(100, 300))
        windows.append(((1, first), (1, second)))
        delays[channel] = [start + float(rng.uniform(low, high)) for start in (first, second)
                           for low, high in ((100, 420), (600, 920))]
    return tuple(windows), delays


def fine_range(case, counts_per_bin, label):
    """Parabolic and centroid zoom frames in turn with the second pass, at one ambient level."""
    case.targets = ["range", "drops", "false_echoes"]
    case.plusargs["max_cycles"] = 6000000  # eleven frames of 400 shots after the safety window
    case.range_modes = [label]
    parabolic = fine_profile()
    centroid = replace(parabolic, centroid=1)
    windows, delays = fine_layout(case.rng)
    case.zoom_targets = delays
    targets = {channel: [(delay, float(case.rng.uniform(1.0, 2.0))) for delay in row]
               for channel, row in delays.items()}
    scene = Scene(ambient=photon_rate(counts_per_bin, FINE_SHOTS), targets=targets, dead_ticks=DEAD_TICKS)

    case.startup()
    case.program_kernel(1, ZOOM_KERNEL, len(ZOOM_KERNEL) // 2)
    case.program_windows(windows)
    case.write(rm.MODE, 2)
    case.program_profile(parabolic, "A")
    case.program_profile(centroid, "B")
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # the frame after the last one waited for starts before ENABLE is cleared
    case.scene(range(FINE_FRAMES + 1), parabolic, scene, label=label)
    case.wait_frames(FINE_FRAMES)
    case.read_last_frame()
    case.finish()


def boundary_delays(profile, windows):
    """Delays at both ends of each span before a valid window, with the tick outside each end."""
    delays = []
    for valid, start in windows:
        span = min(profile.fine_dead_time << profile.zoom_shift, start)
        if valid and span:
            delays += [start - span, start - 1, start]
            if start - span > 0:
                delays.append(start - span - 1)
    return delays


def shots_with_extras(case, frames, profile, scene, extras):
    """Scene events of every shot of `frames`, with the events extras(frame, ordinal) (channel, delay)
    added."""
    close = profile.spad_off + profile.tdc_bound
    for frame in frames:
        for ordinal in range(profile.shots):
            start, events = scene.shot(case.rng, profile)
            events = events + [(channel, start + delay) for channel, delay in extras(frame, ordinal)]
            events.sort(key=lambda item: item[1])
            case.shot_events(frame, ordinal, start, events, close)


def run_phase(case, first, frames, fill):
    """Frames from `first` under the configuration just committed, then ENABLE cleared. fill(frames) makes
    the shots. Returns the next frame number.

    One frame is cut off at its own boundary. Longer runs clear ENABLE while the frame after the last
    one waited for runs, which needs every frame to outlast the processing of the one before and the
    processing to outlast a shot period."""
    if frames == 1:
        fill([first])
        case.enable()
        case.wait_sync(8)
        case.enable(False)
        case.wait_frames(first + 1)
        case.read_last_frame()
        return first + 1
    last = first + frames
    fill(range(first, last + 1))
    case.enable()
    case.wait_frames(last)
    case.enable(False)
    case.wait_frames(last + 1)
    case.read_last_frame()
    return last + 1
