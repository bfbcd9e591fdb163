import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from spatial_scenes import GAUSS, processing_cycles, spatial_profile  # noqa: E402

SEED = "spatial_refusals_and_frame_limits"
SHOTS = 8  # divides P at every COLS
NO_WEIGHTS = dict(weight_centre=0, weight_edge=0, weight_corner=0)


def at_length(profile, cycles):
    """The profile with frames of exactly `cycles`, in 8 shots, or in one shot when 8 do not divide it."""
    shots = SHOTS if cycles % SHOTS == 0 else 1
    return replace(profile, shots=shots, period_cyc=cycles // shots, dither_enable=0, dither_amplitude=0)


def build(case):
    case.targets = ["drops", "ids"]
    case.plusargs["max_cycles"] = 3000000
    running = base_profile(threshold_k=96)
    filtered = spatial_profile(GAUSS)
    spatial_word = rm.PROFILE_A + rm.SPATIAL
    weights_word = rm.PROFILE_A + rm.WEIGHTS

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_mode(0, 8)
    case.program_profile(running)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(1300 + 20 * channel, 1.2), (4500, 0.8)] for channel in range(64)}
    case.scene(range(40), replace(running, shots=24), Scene(ambient=0.002, targets=targets))
    case.wait_frames(1)

    # reserved bits of the new words and of MODE read as zero
    case.write(spatial_word, 0xFFFFFFFF)
    case.read(spatial_word, 0x0000FF01, 0xFFFFFFFF)
    case.write(weights_word, 0xFFFFFFFF)
    case.read(weights_word, 0x00FFFFFF, 0xFFFFFFFF)
    case.write(rm.MODE, 0xFFFFFFFF)
    case.read(rm.MODE, 0x33, 0xFFFFFFFF)
    case.read(rm.RUN_PROFILE + rm.SPATIAL, 0, 0xFFFFFFFF)
    case.program_mode(0, 8)

    # all-zero weights, alone, under a lower reason, and in profile B, while the old configuration runs
    case.program_profile(replace(filtered, **NO_WEIGHTS))
    case.commit(reason=rm.SPATIAL_WEIGHTS)
    case.program_profile(replace(filtered, **NO_WEIGHTS, gate_start=8192))
    case.commit(reason=rm.GATE_RANGE)
    case.program_mode(2, 8)
    case.program_profile(filtered)
    case.program_profile(replace(filtered, **NO_WEIGHTS, spatial_gate=255), "B")
    case.commit(reason=rm.SPATIAL_WEIGHTS, profile_bit=1)
    # zero weights with SPATIAL clear are accepted
    case.program_mode(0, 8)
    case.program_profile(replace(running, **NO_WEIGHTS, spatial_gate=255))
    case.commit(reason=0, cfg_id=2)
    case.wait_id(2)
    case.wait_frames(case.trailers + 1)
    case.read_last_frame()

    # FRAME_SHORT at P - 1 and P for each COLS, P from the shadow COLS
    cfg_id = 2
    for cols in (1, 2, 4, 8):
        limit = processing_cycles(cols)
        case.program_mode(0, cols)
        case.program_profile(at_length(filtered, limit - 1))
        case.commit(reason=rm.FRAME_SHORT)
        case.program_profile(at_length(filtered, limit))
        cfg_id += 1
        case.commit(reason=0, cfg_id=cfg_id)
        case.wait_id(cfg_id)
        case.wait_frames(case.trailers + 2)
        case.read_last_frame()
        case.read(rm.RUN_PROFILE + rm.SPATIAL, filtered.words()[rm.SPATIAL], 0xFFFFFFFF)
    # the limit follows COLS: a frame that fits COLS 1 is short at COLS 8
    case.program_mode(0, 8)
    case.program_profile(at_length(filtered, processing_cycles(1)))
    case.commit(reason=rm.FRAME_SHORT)
    # with dither the minimum period counts
    exact = at_length(filtered, processing_cycles(8))
    case.program_profile(replace(exact, period_cyc=exact.period_cyc + 17, dither_enable=1, dither_amplitude=17))
    cfg_id += 1
    case.commit(reason=0, cfg_id=cfg_id)
    case.program_profile(replace(exact, period_cyc=exact.period_cyc + 17, dither_enable=1, dither_amplitude=18))
    case.commit(reason=rm.FRAME_SHORT)
    case.wait_id(cfg_id)
    case.wait_frames(case.trailers + 1)

    # INTERLEAVE: an unfiltered profile B is checked against the filtered P
    case.program_mode(2, 8)
    case.program_profile(at_length(filtered, processing_cycles(8)))
    case.program_profile(at_length(running, processing_cycles(8) - 1), "B")
    case.commit(reason=rm.FRAME_SHORT, profile_bit=1)
    case.program_profile(at_length(running, processing_cycles(8)), "B")
    cfg_id += 1
    case.commit(reason=0, cfg_id=cfg_id)
    case.wait_id(cfg_id)
    case.wait_frames(case.trailers + 2)
    case.read_last_frame()
    # filtered B and unfiltered A
    case.program_profile(at_length(running, processing_cycles(8) - 1))
    case.program_profile(at_length(filtered, processing_cycles(8)), "B")
    case.commit(reason=rm.FRAME_SHORT)
    # neither filtered: 17,000 holds again
    case.program_profile(at_length(running, rm.PROCESSING_CYCLES))
    case.program_profile(at_length(running, rm.PROCESSING_CYCLES), "B")
    cfg_id += 1
    case.commit(reason=0, cfg_id=cfg_id)
    case.wait_id(cfg_id)
    case.wait_frames(case.trailers + 2)
    case.read_last_frame()
    case.finish()
