from dataclasses import replace

import numpy as np

from lrp_model import regmap as rm
from lrp_model.gen import TICK_LIMIT, Scene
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


# RETURNS IN THE PRE-WINDOW SHARE
SHARE_GATE = dict(gate_start=0, gate_end=2000)
SHARE_PERIOD = 700
SHARE_FRAMES = 18  # per phase, half of them with each profile
SHARE_WINDOW_LAST = 1488  # window 1 ends at the gate's end


class ShareScene(Scene):
    """Ambient detections per channel and shot over the gate, and returns with a width of whole ticks.

    ambient: channel -> detections per shot; targets: channel -> [(delay, detections per shot, width)]."""

    def __init__(self, ambient, targets, dead_ticks):
        super().__init__(ambient=0.0, targets={}, dead_ticks=dead_ticks)
        self.per_channel = ambient
        self.returns = targets

    def shot(self, rng, profile):
        start = int(rng.integers(0, self.start_max + 1))
        span = profile.gate_end - profile.gate_start
        events = []
        for channel in self.channels:
            detected = self.per_channel[channel] / span
            rate = detected / (1 - detected * self.dead_ticks)
            delays = list(rng.integers(profile.gate_start, profile.gate_end, size=rng.poisson(rate * span)))
            for delay, probability, width in self.returns[channel]:
                photons = -np.log(1 - probability)  # the first photon of a live SPAD is detected
                hits = rng.poisson(photons)
                delays += [int(value) for value in np.floor(delay + width * rng.random(hits))]
            for delay in self.detected(delays):
                time = start + int(delay)
                if time < TICK_LIMIT:
                    events.append((channel, time))
        events.sort(key=lambda item: item[1])
        return start, events


def share_profile(fine_dead_time, shots, centroid, **fields):
    return zoom_profile(**{"shots": shots, "period_cyc": SHARE_PERIOD, "dither_enable": 0, "dither_amplitude": 0,
                           "spad_off": 600, "tdc_bound": 40, "zoom_shift": 0, "fine_pileup": 1,
                           "fine_dead_time": fine_dead_time, "centroid": centroid, **SHARE_GATE, **fields})


def share_layout(rng, first_min):
    """Two windows per channel inside the gate, each starting after a whole fine dead time."""
    windows = []
    for channel in range(64):
        first = int(rng.integers(first_min, SHARE_WINDOW_LAST - 512 - 64))
        second = int(rng.integers(first + 512 + 32, SHARE_WINDOW_LAST + 1))
        windows.append(((1, first), (1, second)))
    return tuple(windows)


def share_scene(rng, windows, fine_dead_time):
    """A return of 1 to 3 ticks in the first fine dead time of each window, a new draw per frame."""
    ambient = {channel: float(rng.uniform(0.5, 2.5)) for channel in range(64)}
    targets = {}
    for channel in range(64):
        targets[channel] = [(start + float(rng.uniform(3, fine_dead_time - 6)), float(rng.uniform(0.2, 0.6)),
                             int(rng.integers(1, 4))) for _, start in windows[channel]]
    return ShareScene(ambient, targets, dead_ticks=fine_dead_time)


def share_range(case, taps, label, phases):
    """Parabolic (A) and centroid (B) zoom frames in turn with returns in the pre-window share, one
    phase per ((tau_f, shots) of A, (tau_f, shots) of B), all with one kernel."""
    case.targets = ["range", "drops"]
    case.plusargs["max_cycles"] = 3000000
    case.range_modes = [f"{label}_parabolic", f"{label}_centroid"]
    longest = max(tau for phase in phases for tau, _ in phase)
    windows = share_layout(case.rng, longest)

    case.startup()
    case.program_kernel(1, taps, len(taps) // 2)
    case.program_windows(windows)
    case.write(rm.MODE, 2)
    following = 0
    for cfg_id, phase in enumerate(phases, start=1):
        profiles = [share_profile(tau, shots, centroid) for centroid, (tau, shots) in enumerate(phase)]
        case.program_profile(profiles[0], "A")
        case.program_profile(profiles[1], "B")
        case.commit(reason=0, cfg_id=cfg_id)

        def fill(frames, first=following, profiles=profiles):
            # a new ID starts with profile A
            for frame in frames:
                profile = profiles[(frame - first) % 2]
                name = ("parabolic", "centroid")[profile.centroid]
                scene = share_scene(case.rng, windows, profile.fine_dead_time)
                case.scene([frame], profile, scene, label=f"{label}_{name}")

        following = run_phase(case, following, SHARE_FRAMES, fill)
    case.finish()
