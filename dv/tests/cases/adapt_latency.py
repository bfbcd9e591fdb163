import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import auto, manual, read_frame  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402

SEED = "adapt_latency_long_range_scaled"
FRAMES = 3
SHOTS = 32  # 16 selected slots at a shift of 1
LONG_RANGE = dict(spad_off=660, tdc_bound=140, bin_shift=4, gate_end=16384, range_end=16384)


def build(case):
    case.targets = ["latency", "drops"]
    case.plusargs["max_cycles"] = 3000000
    coarse = manual(base_profile(shots=SHOTS, nms_radius=1, **LONG_RANGE), 1)
    zoom = auto(replace(coarse, zoom=1, manual=1, zoom_shift=1, fine_pileup=1, fine_dead_time=127), 1,
                conf_high=64, int_low=4, int_high=16)
    assert coarse.spad_off + coarse.tdc_bound == 800

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    # every fourth channel has no window and falls back to coarse binning in the zoom frames
    windows = [((channel % 4 != 3, 2000 + 5 * channel), (channel % 4 != 3, 9000 + 5 * channel))
               for channel in range(64)]
    case.program_windows(windows)
    # a shift of 1 everywhere, so every echo is scaled
    case.program_shots([1] * 64)
    case.program_profile(coarse)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # more returns than echo slots in every channel, so each channel sends four points
    targets = {channel: [(2200 + 2600 * n + 5 * channel, 1.5) for n in range(5)] for channel in range(64)}
    for channel in range(64):
        if channel % 4 != 3:
            targets[channel] += [(start + 300 + 250 * n, 1.5) for _, start in windows[channel] for n in range(3)]
    case.scene(range(2 * FRAMES + 4), coarse, Scene(ambient=0.0001, targets=targets, dead_ticks=254))

    case.wait_frames(FRAMES)
    read_frame(case, profiles="")
    case.program_mode(1, 8)
    case.program_profile(zoom)
    case.commit(reason=0, cfg_id=2)
    case.wait_id(2)
    case.wait_frames(case.trailers + FRAMES)
    read_frame(case)
    case.finish()
