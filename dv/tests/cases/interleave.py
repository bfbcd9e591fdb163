from dataclasses import replace

from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "interleave_long_short_with_shadow_edits"


def build(case):
    case.targets = ["ids", "drops"]
    long_range = base_profile(bin_shift=4, range_end=12000, gate_end=12000, spad_off=510, tdc_bound=60,
                              dump_interval=2, kernel=0)
    short_range = base_profile(bin_shift=2, range_end=4096, gate_start=64, gate_end=4096, spad_off=510, tdc_bound=60,
                               zoom=1, manual=1, zoom_shift=1, dump_interval=1, kernel=1, nms_radius=1)

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_kernel(1, [1, 2, 1], 1)
    windows = [((1, 200 + 20 * channel), (channel % 2, 2100)) for channel in range(64)]
    case.program_windows(windows)
    case.write(rm.MODE, 2)
    case.program_profile(long_range, "A")
    case.program_profile(short_range, "B")
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(700 + 30 * channel, 1.2), (6000 + 40 * channel, 0.8)] for channel in range(64)}
    case.scene(range(16), long_range, Scene(ambient=0.0003, targets=targets))

    case.wait_frames(3)
    case.read_last_frame()
    # shadow edits with no commit must not reach any frame
    case.program_profile(replace(short_range, threshold_k=200, nms_radius=4), "B")
    case.write(rm.MODE, 0)
    case.wait_frames(6)
    case.read_last_frame()
    case.write(rm.MODE, 2)
    case.program_profile(replace(long_range, threshold_k=80), "A")
    case.commit(reason=0, cfg_id=2)
    case.wait_id(2)
    case.wait_frames(10)
    case.read_last_frame()
    case.finish()
