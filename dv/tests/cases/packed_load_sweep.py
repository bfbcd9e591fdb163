import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dma_rotation import HIST_BASE  # noqa: E402
from lrp_model import regmap as rm  # noqa: E402
from lrp_model.gen import Scene, base_profile  # noqa: E402
from packed_loads import INFO_FORMAT, INFO_VALID, OFFSET, PACKED, RAW, check_result, read_last_dump, stage  # noqa: E402

# Load results against the dump frame's first word, in cycles. The checker cannot see a pass start,
# so a load that lands after its frame's close allows two orders of tables and passes, and the
# checker builds every order. The 41 offsets therefore run in seven parts, each with at most five
# loads after a close (32 orders), chosen by PACKED_SWEEP_PART.
PARTS = (range(-20, -8), range(-8, -3), range(-3, 2), range(2, 7), range(7, 12), range(12, 17), range(17, 21))
PART = int(os.environ.get("PACKED_SWEEP_PART", "0"))
SEED = f"packed_load_sweep_part_{PART}"
REGION = 1 << 17  # elements per table, two passes of 65,536
LOAD_RESULT = 7  # W + 7 (Update cycles)
# The specification gives the move to PROCESSING only as a range, so the first word's cycle was
# measured on the design: with dither off the close follows from the profile, and the LD_INFO reads
# of a first run showed the last offset that still took the new table. The same sweep shifted by
# one cycle either way fails those reads, and so would a design whose readout starts elsewhere.
# Version 1.5 measured one cycle more than version 1.4, from the readout's decode stage.
FIRST_WORD = 15  # cycles after the frame's close


def table(index, form):
    """Region `index`, first pass at its start and the second 65,536 elements on. A PACKED pass
    gets the whole half, a RAW pass its first two channels, and the rest is discarded."""
    if form == PACKED:
        dims = [(index * REGION, 1, 0), (0, 0, 1)]
    else:
        dims = [(index * REGION, 1, 1024), (0, 1024, 2)]
    return dims, [(1, OFFSET, 0, 65536, 2)]


def build(case):
    if not 1 <= PART <= len(PARTS):
        raise SystemExit(f"packed_load_sweep: set PACKED_SWEEP_PART to 1 to {len(PARTS)}")
    offsets = PARTS[PART - 1]
    case.targets = ["drops"]
    case.notes = ["histogram loads landing from 20 cycles before to 20 after a dump frame's first word"]
    profile = base_profile(dither_enable=0, dither_amplitude=0, dump_interval=1)
    close = (profile.shots - 1) * profile.period_cyc + profile.spad_off + profile.tdc_bound
    forms = [PACKED] + [(RAW, PACKED)[index % 2] for index in range(len(offsets))]

    case.startup()
    case.program_kernel(0, [1, 2, 1], 1)
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    stage(case, *table(len(offsets), forms[0]), forms[0])
    case.write(rm.DMA_LOAD, 0)
    case.idle(8)
    check_result(case, 0)
    case.write(rm.DMA_CTRL, 1)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)

    # Returns early in the shot and no ambient, so the last updates of a frame land long before its
    # close, and the packed frames stay short, which keeps the checker's orders cheap.
    targets = {channel: [(600 + 20 * channel, 1.0)] for channel in range(64)}
    case.scene(range(2 * len(offsets) + 2), profile, Scene(ambient=0.0, targets=targets))

    # A frame whose load lands at or before its first word takes the new table, any other the
    # table before. A load that lands late is left to become active in the next frame, which has
    # no load, because a load written while another waits for its pass start cancels it.
    stage(case, *table(0, forms[1]), forms[1])
    case.enable()
    case.idle(100)
    frames = [0]  # table of every frame, as an index of forms
    active = 0
    for index, offset in enumerate(offsets):
        case.wait_sync(close + FIRST_WORD + offset - LOAD_RESULT)
        case.write(rm.DMA_LOAD, 0)
        case.idle(LOAD_RESULT + 2)
        check_result(case, 0)
        if offset <= 0:
            active = index + 1
        frames.append(active)
        last = index + 1 == len(offsets)
        if last and offset <= 0:
            case.enable(False)
        read_last_dump(case, forms[frames[-2]] << 8 | INFO_VALID | 1, INFO_FORMAT | INFO_VALID | 0xFF)
        if offset > 0:
            active = index + 1
            frames.append(active)
            case.wait_sync(close + FIRST_WORD)
            if last:
                case.enable(False)
            read_last_dump(case, forms[frames[-2]] << 8 | INFO_VALID | 1, INFO_FORMAT | INFO_VALID | 0xFF)
        if not last:
            stage(case, *table(index + 1, forms[index + 2]), forms[index + 2])
    case.wait_frames(len(frames))
    read_last_dump(case, forms[frames[-1]] << 8 | INFO_VALID | 1, INFO_FORMAT | INFO_VALID | 0xFF)
    case.finish()
