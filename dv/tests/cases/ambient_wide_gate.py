import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from lrp_model.process import out_of_window_span  # noqa: E402
from range_scenes import ZOOM_KERNEL  # noqa: E402

SEED = "ambient_wide_gate_16385"
FRAMES = 6  # profile A on even frames, B on odd ones
ZOOM_SHIFT = 1
FINE_DEAD_TIME = 16
WIDE = dict(bin_shift=5, range_end=20000, spad_off=682, tdc_bound=140, shots=20, period_cyc=900, dither_enable=0,
            dither_amplitude=0, ambient_start=400, ambient_length=64, threshold_k=96)


def layout(channel):
    """Two windows inside the observable 2^14 ticks, except every eighth channel, which falls back to
    coarse binning."""
    valid = int(channel % 8 != 7)
    return (valid, 2000 + 20 * channel), (valid, 8000 + 30 * channel)


def build(case):
    case.targets = ["drops"]
    coarse = base_profile(**WIDE, gate_start=0, gate_end=16385)
    zoom = base_profile(**WIDE, gate_start=0, gate_end=20000, zoom=1, manual=1, zoom_shift=ZOOM_SHIFT, kernel=1,
                        nms_radius=4, fine_pileup=1, fine_dead_time=FINE_DEAD_TIME)
    windows = [layout(channel) for channel in range(64)]
    spans = {out_of_window_span(zoom, row) for row in windows if row[0][0]}
    assert min(spans) > 1 << 14, spans

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_kernel(1, ZOOM_KERNEL, len(ZOOM_KERNEL) // 2)
    case.program_windows(windows)
    case.write(rm.MODE, 2)
    case.program_profile(coarse, "A")
    case.program_profile(zoom, "B")
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # coarse returns clear of the ambient bins (12,800 to 14,847 ticks), and two in each window
    coarse_targets = {channel: [(3000 + 40 * channel, 1.5), (9500 + 30 * channel, 1.0)] for channel in range(64)}
    zoom_targets = {}
    for channel, row in enumerate(windows):
        if row[0][0]:
            zoom_targets[channel] = [(start + offset, 1.5) for _, start in row for offset in (300, 700)]
        else:
            zoom_targets[channel] = coarse_targets[channel]
    dead_ticks = FINE_DEAD_TIME << ZOOM_SHIFT
    case.scene(range(0, FRAMES + 2, 2), coarse, Scene(ambient=0.0005, targets=coarse_targets))
    case.scene(range(1, FRAMES + 2, 2), zoom, Scene(ambient=0.0005, targets=zoom_targets, dead_ticks=dead_ticks))

    case.wait_frames(2)
    case.read_last_frame()
    case.wait_frames(FRAMES)
    case.read_last_frame()
    case.finish()

