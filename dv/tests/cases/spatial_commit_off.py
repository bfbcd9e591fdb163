import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene  # noqa: E402
from spatial_short_frame import shortest  # noqa: E402

SEED = "spatial_commit_off_shortest_frames"
FRAMES = 6
UNFILTERED_SHOTS = 20


def build(case):
    case.targets = ["drops", "latency"]
    filtered, unfiltered = shortest()
    unfiltered = replace(unfiltered, shots=UNFILTERED_SHOTS, period_cyc=rm.PROCESSING_CYCLES // UNFILTERED_SHOTS)
    assert unfiltered.shots * unfiltered.min_period == rm.PROCESSING_CYCLES

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.program_mode(0, 8)
    case.program_profile(filtered)
    case.commit(reason=0, cfg_id=1)
    case.write(rm.IRQ_ENABLE, 1 << rm.IRQ_FRAME_HELD)
    case.enable()

    targets = {channel: [(800 + 1500 * n + 5 * channel, 1.5) for n in range(5)] for channel in range(64)}
    case.scene(range(2 * FRAMES + 4), unfiltered, Scene(ambient=0.0003, targets=targets))

    case.wait_frames(FRAMES)
    case.read(rm.IRQ_STATUS, 0, 1 << rm.IRQ_FRAME_HELD)
    case.read(rm.HELD_CYCLES, 0, 0xFFFFFFFF)
    case.read_last_frame()

    # the first unfiltered frame waits for the last filtered one to drain, which holds one boundary
    case.program_profile(unfiltered)
    case.commit(reason=0, cfg_id=2)
    case.wait_id(2)
    case.wait_frames(case.trailers + 3)
    case.read(rm.IRQ_STATUS, 1 << rm.IRQ_FRAME_HELD, 1 << rm.IRQ_FRAME_HELD)
    case.read(rm.HELD_CYCLES)
    case.write(rm.IRQ_STATUS, 1 << rm.IRQ_FRAME_HELD)
    case.wait_frames(case.trailers + FRAMES)
    case.read(rm.IRQ_STATUS, 0, 1 << rm.IRQ_FRAME_HELD)
    case.read_last_frame()
    case.finish()

