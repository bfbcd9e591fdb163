import os
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from adapt_scenes import auto, fewest_shots, manual  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402

SEED = "adapt_refusals_and_edges"


def build(case):
    case.targets = ["drops", "ids"]
    case.plusargs["max_cycles"] = 3000000
    running = base_profile(threshold_k=96)
    long_slots = replace(running, period_cyc=1200, dither_amplitude=0, dither_enable=0)
    adapt_word = rm.PROFILE_A + rm.ADAPT
    marks_word = rm.PROFILE_A + rm.MARKS

    case.startup()
    case.program_kernel(0, [1, 2, 3, 2, 1], 2)
    case.program_profile(running)
    case.commit(reason=0, cfg_id=1)
    case.enable()

    targets = {channel: [(1300 + 20 * channel, 1.2), (4500, 0.8)] for channel in range(64)}
    case.scene(range(40), replace(running, shots=32), Scene(ambient=0.0005, targets=targets))
    case.wait_frames(1)

    # reserved bits of the new words and of the SHOTS table read as zero, and its index wraps at 64
    case.write(adapt_word, 0xFFFFFFFF)
    case.read(adapt_word, 0x0000FF73, 0xFFFFFFFF)
    case.write(marks_word, 0xFFFFFFFF)
    case.read(marks_word, 0xFFFFFFFF, 0xFFFFFFFF)
    case.write(rm.CAL_ADDR, rm.CAL_SHOTS << 8 | 63)
    case.write(rm.CAL_DATA, 0xFFFFFFFF)
    case.read(rm.CAL_ADDR, rm.CAL_SHOTS << 8, 0x3FF)
    case.write(rm.CAL_ADDR, rm.CAL_SHOTS << 8 | 127)
    case.read(rm.CAL_DATA, 7, 0xFFFFFFFF)
    case.read(rm.RUN_PROFILE + rm.ADAPT, 0, 0xFFFFFFFF)
    case.program_shots([channel % 8 for channel in range(64)])

    # ADAPT 3 is a field out of range
    case.program_profile(replace(running, adapt=3))
    case.commit(reason=rm.FIELD_RANGE)

    # SPATIAL with ADAPT, MANUAL and AUTO, and ahead of too few shots
    filtered = replace(running, shots=24, spatial=1, weight_centre=16)
    case.program_profile(manual(filtered, 0))
    case.commit(reason=rm.SPATIAL_ADAPT)
    case.program_profile(auto(filtered, 0, conf_high=96))
    case.commit(reason=rm.SPATIAL_ADAPT)
    case.program_profile(manual(filtered, 7))
    case.commit(reason=rm.SPATIAL_ADAPT)
    # zero weights come first
    case.program_profile(manual(replace(filtered, weight_centre=0), 0))
    case.commit(reason=rm.SPATIAL_WEIGHTS)

    # too few shots at shifts 0, 1 and 7, one shot short of the fewest accepted
    for shift_max in (0, 1, 7):
        case.program_profile(manual(replace(long_slots, shots=fewest_shots(shift_max) - 1), shift_max))
        case.commit(reason=rm.ADAPT_SHOTS)
    case.program_profile(auto(replace(long_slots, shots=fewest_shots(3) - 1), 3, conf_high=96))
    case.commit(reason=rm.ADAPT_SHOTS)
    # ahead of the marks
    case.program_profile(auto(replace(long_slots, shots=fewest_shots(3) - 1), 3, conf_high=0, int_low=10, int_high=0))
    case.commit(reason=rm.ADAPT_SHOTS)
    # ADAPT OFF takes any shot count
    case.program_profile(replace(long_slots, shots=15, shift_max=7))
    case.commit(reason=0, cfg_id=2)
    case.wait_id(2)
    case.wait_frames(case.trailers + 1)
    case.read_last_frame()

    # the marks: INT_HIGH against 4 INT_LOW and CONF_HIGH against K at full width, AUTO only
    marks = (
        (dict(int_low=40, int_high=159, conf_high=96), rm.ADAPT_MARKS),
        (dict(int_low=16384, int_high=65535, conf_high=96), rm.ADAPT_MARKS),
        (dict(int_low=40, int_high=160, conf_high=95), rm.ADAPT_MARKS),
        (dict(int_low=0, int_high=0, conf_high=0), rm.ADAPT_MARKS),
    )
    for fields, reason in marks:
        case.program_profile(auto(running, 0, **fields))
        case.commit(reason=reason)
    case.program_profile(manual(replace(running, conf_high=0, int_low=40, int_high=0), 0))
    case.commit(reason=0, cfg_id=3)
    case.program_profile(auto(replace(running, threshold_k=255), 0, conf_high=254))
    case.commit(reason=rm.ADAPT_MARKS)
    case.program_profile(auto(replace(running, threshold_k=255), 0, conf_high=255))
    case.commit(reason=0, cfg_id=4)
    case.program_profile(auto(running, 0, int_low=16383, int_high=65532))
    case.commit(reason=0, cfg_id=5)
    case.wait_id(5)
    case.wait_frames(case.trailers + 2)
    case.read_last_frame()
    case.read_adapt_state("A")

    # profile B: checked in INTERLEAVE only, with profile A's lowest code first
    case.program_profile(running)
    case.program_profile(auto(running, 0, conf_high=95), "B")
    case.commit(reason=0, cfg_id=6)
    case.program_mode(2, 8)
    case.commit(reason=rm.ADAPT_MARKS, profile_bit=1)
    # a filtered B lengthens the frame check of A too
    case.program_profile(replace(running, shots=24))
    case.program_profile(manual(replace(running, shots=24, spatial=1, weight_centre=16), 0), "B")
    case.commit(reason=rm.SPATIAL_ADAPT, profile_bit=1)
    case.program_profile(manual(replace(long_slots, shots=30), 1))
    case.commit(reason=rm.ADAPT_SHOTS)
    case.program_profile(auto(replace(long_slots, shots=fewest_shots(1)), 1, conf_high=96, int_low=1, int_high=4))
    case.program_profile(manual(replace(running, shots=fewest_shots(1)), 1), "B")
    case.commit(reason=0, cfg_id=7)
    case.wait_id(7)
    case.wait_frames(case.trailers + 4)
    case.read_last_frame()
    case.read_shift_shots()
    case.read_adapt_state("A")
    case.read_adapt_state("B")
    case.finish()
