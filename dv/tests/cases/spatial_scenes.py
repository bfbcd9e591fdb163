import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from range_scenes import COARSE_KERNEL, NORMAL, tick_rate  # noqa: E402

GAUSS = dict(weight_centre=4, weight_edge=2, weight_corner=1)  # 1/4, 1/8, 1/16
PLAIN_SUM = dict(weight_centre=16, weight_edge=16, weight_corner=16)
IDENTITY = dict(weight_centre=16, weight_edge=0, weight_corner=0)
GATE_TWO = 32  # g = 2.0
RANGE_FRAMES_PER_MODE = 12
ALL_CHANNELS = (1 << 64) - 1


def processing_cycles(cols):
    return rm.PROCESSING_CYCLES + (cols + 1) * rm.SPATIAL_CHANNEL_CYCLES


def spatial_profile(weights, gate=0, **fields):
    """Coarse profile with the filter on, 24 shots so that frames outlast the filter at COLS 8."""
    return base_profile(**{"shots": 24, "threshold_k": 96, "spatial": 1, "spatial_gate": gate, **weights, **fields})


# GRID
def place(channel, cols):
    return divmod(channel, cols)


def neighbours(channel, cols, mask=ALL_CHANNELS):
    """(neighbour, is_edge) of every enabled neighbour that lies in the grid."""
    rows = 64 // cols
    row, column = place(channel, cols)
    found = []
    for row_step in (-1, 0, 1):
        for column_step in (-1, 0, 1):
            if row_step == 0 and column_step == 0:
                continue
            r, k = row + row_step, column + column_step
            if 0 <= r < rows and 0 <= k < cols and mask >> (r * cols + k) & 1:
                found.append((r * cols + k, row_step == 0 or column_step == 0))
    return found


def surfaces(rng, cols, count=4):
    """Planar surfaces across the grid, each a return in every channel. Slopes stay within 6 ticks per
    row or column, so neighbours see one surface within a bin or so and the filter sums them."""
    rows = 64 // cols
    centres = []
    while len(centres) < count:
        centre = float(rng.uniform(700, 6600))
        if all(abs(centre - other) > 1100 for other in centres):
            centres.append(centre)
    targets = {channel: [] for channel in range(64)}
    for centre in centres:
        slope_row = float(rng.uniform(-6, 6)) * (1 if rows <= 8 else 8 / rows)
        slope_column = float(rng.uniform(-6, 6))
        for channel in range(64):
            row, column = place(channel, cols)
            delay = centre + slope_row * (row - rows / 2) + slope_column * (column - cols / 2)
            targets[channel].append((delay, float(rng.uniform(0.6, 1.6))))
    return targets


def returns_near(targets, cols, mask=ALL_CHANNELS):
    """Return delays of each channel and its neighbours, which a filtered channel may report."""
    near = {}
    for channel in range(64):
        delays = [delay for delay, _ in targets.get(channel, [])]
        for other, _ in neighbours(channel, cols, mask):
            delays += [delay for delay, _ in targets.get(other, [])]
        near[channel] = delays
    return near


# FIRMWARE
def start(case, mode, cols, profile_a, profile_b=None, cfg_id=1, offsets=None):
    case.startup()
    case.program_kernel(0, COARSE_KERNEL, len(COARSE_KERNEL) // 2)
    if offsets is not None:
        case.program_offsets(offsets)
    case.program_mode(mode, cols)
    case.program_profile(profile_a)
    if profile_b is not None:
        case.program_profile(profile_b, "B")
    case.commit(reason=0, cfg_id=cfg_id)
    case.enable()


def judged_frames(case, count):
    """Waits for `count` trailers, reading the last frame every fourth frame."""
    for frame in range(4, count + 1, 4):
        case.wait_frames(frame)
        case.read_last_frame()
    if count % 4:
        case.wait_frames(count)
        case.read_last_frame()


# RANGE ACCURACY
def spatial_range(case, weights, cols, label, centroid_plain, centroid_pileup):
    """INTERLEAVE with the filter on in both profiles, pile-up correction off in A and on in B."""
    case.targets = ["range", "drops", "false_echoes"]
    case.range_modes = [f"{label}_plain", f"{label}_pileup"]
    plain = spatial_profile(weights, centroid=centroid_plain)
    pileup = replace(plain, pileup_enable=1, dead_time=16, centroid=centroid_pileup)
    targets = surfaces(case.rng, cols)
    case.zoom_targets = returns_near(targets, cols)
    scene = Scene(ambient=tick_rate(NORMAL, 1 << plain.bin_shift, plain.shots), targets=targets)
    frames = 2 * RANGE_FRAMES_PER_MODE

    start(case, 2, cols, plain, pileup)
    for frame in range(frames + 3):
        case.scene([frame], plain, scene, label=f"{label}_{'pileup' if frame % 2 else 'plain'}")
    judged_frames(case, frames)
    case.finish()
