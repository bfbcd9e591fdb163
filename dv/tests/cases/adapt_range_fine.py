import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import manual, read_frame  # noqa: E402
from fine_scenes import DEAD_TICKS, fine_layout, fine_profile, photon_rate  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402
from range_scenes import ZOOM_KERNEL  # noqa: E402

SEED = "adapt_range_manual_shifts_fine_pileup"
FRAMES = 12
SHOTS = 400
SHIFT_MAX = 3
TABLE = [(0, 1, 2, 3, 4, 5, 6, 7)[channel % 8] for channel in range(64)]  # entries above 3 clamp to 3


def build(case, shots=SHOTS):
    case.targets = ["range", "drops", "false_echoes"]
    case.range_modes = ["adapt_fine"]
    case.plusargs["max_cycles"] = 6000000
    # the default SPAD window, so that 400 shots make a frame of 168,000 cycles
    parabolic = manual(fine_profile(shots=shots, period_cyc=420, dither_enable=0, dither_amplitude=0, spad_off=342,
                                    tdc_bound=40), SHIFT_MAX)
    centroid = replace(parabolic, centroid=1)
    windows, delays = fine_layout(case.rng)
    case.zoom_targets = delays
    targets = {channel: [(delay, float(case.rng.uniform(1.0, 2.0))) for delay in row]
               for channel, row in delays.items()}
    scene = Scene(ambient=photon_rate(1.0, shots), targets=targets, dead_ticks=DEAD_TICKS)

    case.startup()
    case.program_kernel(1, ZOOM_KERNEL, len(ZOOM_KERNEL) // 2)
    case.program_windows(windows)
    case.program_shots(TABLE)
    case.write(rm.MODE, 2)
    case.program_profile(parabolic, "A")
    case.program_profile(centroid, "B")
    case.commit(reason=0, cfg_id=1)
    case.enable()

    case.scene(range(FRAMES + 2), parabolic, scene, label="adapt_fine")
    case.wait_frames(FRAMES)
    read_frame(case)
    case.finish()
