import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from lrp_model.process import out_of_window_span  # noqa: E402
from range_scenes import ZOOM_KERNEL  # noqa: E402

SEED = "ambient_wide_gate_long_34000"
SHOTS = 34000
PERIOD = 330  # 1,011 slots in a safety window, so the default cap refuses none
FINE_DEAD_TIME = 127
WINDOWS = ((1, 1000), (0, 0))
LIT_CHANNELS = range(8)


def build(case):
    case.targets = ["drops"]
    case.plusargs["max_cycles"] = 13000000
    profile = base_profile(shots=SHOTS, period_cyc=PERIOD, dither_enable=0, dither_amplitude=0, spad_off=250,
                           tdc_bound=40, bin_shift=5, gate_start=0, gate_end=32767, range_end=32767, zoom=1,
                           manual=1, zoom_shift=0, kernel=1, nms_radius=4, threshold_k=96, fine_pileup=1,
                           fine_dead_time=FINE_DEAD_TIME)
    span = out_of_window_span(profile, WINDOWS)
    # S x U past 2^30, so a 30-bit exposure would wrap
    assert SHOTS * span >= 1 << 30, SHOTS * span

    case.startup()
    case.program_kernel(1, ZOOM_KERNEL, len(ZOOM_KERNEL) // 2)
    case.program_windows([WINDOWS] * 64)
    case.write(rm.MODE, 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(1200 + 4 * channel, 0.02), (1400 + 4 * channel, 0.03)] for channel in LIT_CHANNELS}
    case.scene([0], profile, Scene(ambient=0.0001, targets=targets, channels=LIT_CHANNELS,
                                   dead_ticks=FINE_DEAD_TIME))
    case.wait_sync(8)
    case.enable(False)
    case.wait_frames(1)
    case.read_last_frame()
    case.finish()
