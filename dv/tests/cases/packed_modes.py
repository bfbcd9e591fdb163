import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import ChannelScene, auto, fill  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402
from lrp_model.gen import base_profile  # noqa: E402
from packed_zeros import (HIST_BASE, ID_PACKED, RAW_BEATS, ROTATION_DIMS, SLOT, load_hist,  # noqa: E402
                          read_frame_shifts, read_last_dump)
from range_scenes import ZOOM_KERNEL, tick_rate, zoom_layout, zoom_profile  # noqa: E402

SEED = "packed_modes_zoom_auto_disabled"
SHIFT_MAX = 2
AUTO_SHOTS = 64  # a frame well beyond the readout, so a load after a trailer is active at the next pass
SEEDS = [channel % 3 for channel in range(64)]  # frames 0 and 1 run these shifts
PACKED_SLOTS = 5  # frames 1 to 5, each in its own slot after the raw frame's
PACKED_DIMS = [(0, 1, 1024), (SLOT, 1024, 66)]
PACKED_MODS = [(1, 0, 0, SLOT, PACKED_SLOTS)]
DISABLED = [*range(8, 16), *range(40, 48)]


def build(case):
    case.targets = ["drops"]
    case.plusargs.update({"hist_full_strobes": 1, "hist_addr_lo": f"{HIST_BASE + 2 * SLOT:08x}",
                          "hist_addr_hi": f"{HIST_BASE + 2 * SLOT * (PACKED_SLOTS + 1):08x}"})
    adaptive = auto(base_profile(shots=AUTO_SHOTS, period_cyc=420, dump_interval=1), SHIFT_MAX)
    mask = (1 << 64) - 1
    for channel in DISABLED:
        mask &= ~(1 << channel)
    zoom = zoom_profile(dump_interval=1, channel_mask=mask)
    windows, zoom_targets = zoom_layout(case.rng)

    ambient = {channel: 0.0003 for channel in range(64)}
    targets = {channel: [(1000 + 60 * channel, 1.5)] for channel in range(64)}
    fill(case, range(3), adaptive, ChannelScene(ambient, targets))
    enabled = [channel for channel in range(64) if channel not in DISABLED]
    scene = Scene(ambient=tick_rate(0.1, 1 << zoom.zoom_shift, zoom.shots),
                  targets={channel: zoom_targets[channel] for channel in enabled}, channels=enabled)
    case.scene(range(3, 8), zoom, scene)

    case.startup()
    case.read(rm.ID, ID_PACKED, 0xFFFFFFFF)
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_kernel(1, ZOOM_KERNEL, len(ZOOM_KERNEL) // 2)
    case.program_shots(SEEDS)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, 0x20000000)
    load_hist(case, ROTATION_DIMS, [], packed=False)
    case.write(rm.DMA_CTRL, 3)
    case.program_profile(adaptive)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    # AUTO with mixed shifts: frame 0 raw, frame 1 packed, both on the seeded shifts
    case.wait_frames(1)
    case.read_last_frame()
    case.read_shift_shots()
    read_frame_shifts(case, SEEDS)
    read_last_dump(case, 0, 1, False, RAW_BEATS, shifts=SEEDS)
    load_hist(case, PACKED_DIMS, PACKED_MODS, packed=True)
    case.wait_frames(2)
    case.read_last_frame()
    case.read_shift_shots()
    read_frame_shifts(case, SEEDS)
    read_last_dump(case, 1, 1, True, shifts=SEEDS)
    case.enable(False)

    # frame 2 runs the first AUTO results, so its shifts are the model's to judge
    case.wait_frames(3)
    case.read_last_frame()
    case.read_shift_shots()
    read_frame_shifts(case)
    read_last_dump(case, 2, 1, True)

    # zoom frames with disabled channels, whose blocks are dumped all the same
    case.program_windows(windows)
    case.write(rm.MODE, 1)
    case.program_profile(zoom)
    case.commit(reason=0, cfg_id=2)
    case.enable()
    case.wait_id(2)
    case.wait_frames(4)
    case.read_last_frame()
    read_frame_shifts(case, [0] * 64)
    read_last_dump(case, 3, 2, True, shifts=[0] * 64)
    case.finish()
