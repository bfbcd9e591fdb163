from lrp_model import regmap as rm

RAW, PACKED = rm.FORMAT_RAW, rm.FORMAT_PACKED
PACKED_ALIGN = 5
OFFSET, STRIDE, SIZE = 0, 1, 2
INFO_FORMAT = 1 << 8
INFO_CUT = 1 << 9
INFO_DMA_ERROR = 1 << 10
INFO_VALID = 1 << 11
STATUS_LOADED = 1 << 4
STATUS_REASON = 7 << 8
STATUS_BUSY = 1 << 16
STATUS_DUMP_CUT = 1 << 17
IRQ_DUMP_CUT = 1 << 10
SLOT_ELEMENTS = 67584  # the rotation slot of the interface specification, 66 rows of 1,024
ROTATION_DIMS = [(0, 1, 1024), (0, 1024, 66)]
ROTATION_MODS = [(1, OFFSET, 0, SLOT_ELEMENTS, 4)]


def stage(case, dims, mods, form):
    """Histogram staging entries and DESC_COUNT with FORMAT. dims: (offset, stride, size);
    mods: (target, param, subtract, displacement, count). Entries past the lists are cleared."""
    for index in range(4):
        case.write(rm.DESC_SEL, index << 1)
        offset, stride, size = dims[index] if index < len(dims) else (0, 0, 0)
        case.write(rm.DIM_OFFSET, offset)
        case.write(rm.DIM_STRIDE, stride)
        case.write(rm.DIM_SIZE, size)
        target, param, subtract, displacement, count = mods[index] if index < len(mods) else (0, 0, 0, 0, 0)
        case.write(rm.MOD_CTRL, target | param << 4 | subtract << 8 | count << 16)
        case.write(rm.MOD_DISP, displacement)
    case.write(rm.DESC_SEL, 0)
    case.write(rm.DESC_COUNT, len(dims) | len(mods) << 4 | form << 8)


def load(case, dims, mods, form, reason=0, count=None):
    """Staging, DMA_LOAD and a DMA_STATUS read of the result. `count` overrides NUM_DIMS and
    NUM_MODS when the entries should hold more than the table uses."""
    stage(case, dims, mods, form)
    if count is not None:
        case.write(rm.DESC_COUNT, count | form << 8)
    case.write(rm.DMA_LOAD, 0)
    case.idle(8)
    check_result(case, reason)


def check_result(case, reason):
    loaded = STATUS_LOADED if reason == 0 else 0
    case.read(rm.DMA_STATUS, loaded | reason << 8, STATUS_LOADED | STATUS_REASON | STATUS_BUSY)


def read_last_dump(case, info=None, mask=0):
    """LD_NUMBER first and last, so that a frame completing between the reads shows."""
    case.read(rm.LD_NUMBER)
    case.read(rm.LD_INFO, info or 0, mask)
    case.read(rm.LD_LENGTH)
    case.read(rm.LD_NUMBER)
