import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402
from spatial_scenes import GATE_TWO, GAUSS, processing_cycles, spatial_profile  # noqa: E402

SEED = "spatial_shortest_accepted_frames"
FRAMES = 8
SHOTS = 19
PERIOD = processing_cycles(8) // SHOTS  # 19 x 1,016 is exactly the FRAME_SHORT limit at COLS 8


def shortest():
    filtered = spatial_profile(GAUSS, gate=GATE_TWO, shots=SHOTS, period_cyc=PERIOD, dither_enable=0,
                               dither_amplitude=0, nms_radius=1)
    assert filtered.shots * filtered.min_period == processing_cycles(8)
    return filtered, replace(filtered, spatial=0, spatial_gate=0, weight_centre=0, weight_edge=0, weight_corner=0)


def build(case):
    case.targets = ["drops", "no_hold", "latency"]
    filtered, unfiltered = shortest()

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_mode(0, 8)
    case.program_profile(filtered)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(800 + 1500 * n + 5 * channel, 1.5) for n in range(5)] for channel in range(64)}
    case.scene(range(2 * FRAMES + 4), filtered, Scene(ambient=0.0003, targets=targets))

    # filtered frames back to back, then INTERLEAVE with profile B unfiltered at the same length
    case.wait_frames(FRAMES)
    case.read(rm.IRQ_STATUS, 0, 1 << rm.IRQ_FRAME_HELD)
    case.read_last_frame()
    case.program_mode(2, 8)
    case.program_profile(unfiltered, "B")
    case.commit(reason=0, cfg_id=2)
    case.wait_id(2)
    case.wait_frames(case.trailers + FRAMES)
    case.read(rm.IRQ_STATUS, 0, 1 << rm.IRQ_FRAME_HELD)
    case.read(rm.HELD_CYCLES, 0, 0xFFFFFFFF)
    case.read_last_frame()
    case.finish()
