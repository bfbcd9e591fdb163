from dataclasses import replace

from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

COARSE_KERNEL = [1, 2, 3, 2, 1]
ZOOM_KERNEL = [1, 2, 3, 4, 5, 4, 3, 2, 1]
ZOOM_SHIFT = 1
WINDOW_TICKS = 512 << ZOOM_SHIFT
FRAMES_PER_MODE = 12
NIGHT_FRAMES_PER_BINNING = 18  # fewer echoes per channel at night
NORMAL = 0.1  # counts per bin per frame


def coarse_profile(**fields):
    return base_profile(**{"threshold_k": 96, **fields})


LONG_SHOT = dict(spad_off=600, tdc_bound=150)  # room for more events per shot on the four TDC lanes


def zoom_profile(**fields):
    return base_profile(**{"threshold_k": 96, "zoom": 1, "manual": 1, "zoom_shift": ZOOM_SHIFT, "kernel": 1,
                           "nms_radius": 4, **fields})


def tick_rate(counts_per_bin, ticks_per_bin, shots):
    """Ambient rate per tick and shot that gives `counts_per_bin` in each bin of a frame."""
    return counts_per_bin / (ticks_per_bin * shots)


def coarse_targets(rng, count=4):
    """Returns per channel at least 600 ticks apart, clear of the ambient window."""
    targets = {}
    for channel in range(64):
        delays = []
        while len(delays) < count:
            delay = float(rng.uniform(300, 7000))
            if all(abs(delay - other) > 600 for other in delays):
                delays.append(delay)
        targets[channel] = [(delay, float(rng.uniform(0.6, 1.6))) for delay in delays]
    return targets


def zoom_layout(rng, per_window=2):
    """Two manual windows per channel with returns well inside each window."""
    windows = []
    targets = {}
    for channel in range(64):
        first = int(rng.integers(0, 3000))
        second = first + WINDOW_TICKS + int(rng.integers(200, 8192 - 2 * WINDOW_TICKS - first))
        windows.append(((1, first), (1, second)))
        targets[channel] = []
        for start in (first, second):
            for low, high in ((100, 420), (600, 920))[:per_window]:
                targets[channel].append((start + float(rng.uniform(low, high)), float(rng.uniform(1.0, 2.0))))
    return tuple(windows), targets


def start(case, profile_a, profile_b=None, windows=None):
    """Kernels, profiles and windows, one commit, then frames run."""
    case.startup()
    case.program_kernel(0, COARSE_KERNEL, len(COARSE_KERNEL) // 2)
    case.program_kernel(1, ZOOM_KERNEL, len(ZOOM_KERNEL) // 2)
    if windows is not None:
        case.program_windows(windows)
    if profile_b is not None:
        case.write(rm.MODE, 2)
        case.program_profile(profile_b, "B")
    elif profile_a.zoom:
        case.write(rm.MODE, 1)
    case.program_profile(profile_a)
    case.commit(reason=0, cfg_id=1)
    case.enable()


def interleaved(case, profile_a, profile_b, scene_a, scene_b, label=None, frames=2 * FRAMES_PER_MODE,
                windows=None):
    """Profile A on even frames and B on odd ones, each with its own scene, under one commit."""
    start(case, profile_a, profile_b, windows)
    case.scene(range(0, frames + 4, 2), profile_a, scene_a, label=label)
    case.scene(range(1, frames + 4, 2), profile_b, scene_b, label=label)
    case.wait_frames(frames)
    case.read_last_frame()
    case.finish()


def night(case, counts_per_bin, label, threshold_k=96):
    """Coarse and zoom frames in turn at one ambient level per bin of the frame's own binning."""
    case.targets = ["range", "drops"]
    case.range_modes = [label, f"{label}_coarse", f"{label}_zoom"]
    coarse = coarse_profile(threshold_k=threshold_k)
    zoom = zoom_profile(threshold_k=threshold_k)
    # fewer returns than echo slots, so that ambient peaks near the threshold fill the rest
    windows, zoom_targets = zoom_layout(case.rng, per_window=1)
    scene_coarse = Scene(ambient=tick_rate(counts_per_bin, 1 << coarse.bin_shift, coarse.shots),
                         targets=coarse_targets(case.rng, count=2))
    scene_zoom = Scene(ambient=tick_rate(counts_per_bin, 1 << ZOOM_SHIFT, zoom.shots), targets=zoom_targets)
    interleaved(case, coarse, zoom, scene_coarse, scene_zoom, label=label, frames=2 * NIGHT_FRAMES_PER_BINNING,
                windows=windows)


def pileup(profile):
    return replace(profile, pileup_enable=1, dead_time=16)
