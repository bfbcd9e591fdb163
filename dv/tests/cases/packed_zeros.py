import numpy as np

from lrp_model import regmap as rm
from lrp_model.gen import Scene, base_profile

SEED = "packed_zeros_empty_frames"
FRAMES = 2

# PACKED DUMP REGISTERS AND SIZES
ID_PACKED = rm.ID_VALUE
FORMAT_BIT = 1 << 8  # DESC_COUNT
DUMP_CUT_STATUS = 1 << 17  # DMA_STATUS
DUMP_CUT_IRQ = 1 << 10  # IRQ_STATUS and IRQ_ENABLE
REASON_PACKED_ALIGN = 5
LF_SHIFTS = 0x160
LD_NUMBER = 0x280
LD_INFO = 0x284
LD_LENGTH = 0x288
LD_SHIFTS = 0x290
RAW_BEATS = 8192
PACKED_MIN_BEATS = 197
PACKED_MAX_BEATS = 8389
GROUP_BINS = 16
BEAT_BITS = 128

HIST_BASE = 0x10000000
POINTS_BASE = 0x20000000
SLOT = 67584  # elements of a slot that holds the largest packed frame
ROTATION_DIMS = [(0, 1, 1024), (0, 1024, 66)]
ROTATION_MODS = [(1, 0, 0, SLOT, 4)]  # (target, parameter, subtract, displacement, count)


def packed_length(hist):
    """Beats of the packed frame of a 64 x 1,024 histogram: four header beats, a block per channel
    padded to whole beats, and the trailer."""
    beats = 4 + 1
    for channel in np.asarray(hist).reshape(64, -1):
        bits = 0
        for group in channel.reshape(-1, GROUP_BINS):
            bits += 5 + GROUP_BINS * int(np.bitwise_or.reduce(group)).bit_length()
        beats += -(-bits // BEAT_BITS)
    return beats


def frame_hist(case, frame, profile):
    """Counts of one frame's events that this case gave, for cases whose every event lands in the
    gate and every shot fires with every channel's gate open."""
    hist = np.zeros((64, 1024), dtype=np.int64)
    for (number, _), entry in case.epochs[case.epoch]["shots"].items():
        if number != frame:
            continue
        for channel, time in entry["events"]:
            delay = time - entry["start_time"]
            if profile.gate_start <= delay < profile.gate_end:
                hist[channel, delay >> profile.bin_shift] += 1
    return np.minimum(hist, 0xFFFF)


def shift_words(shifts):
    """LF_SHIFTS and LD_SHIFTS words of 64 shifts, channel 8j + k in bits 4k + 2:4k of word j."""
    return [sum((shifts[8 * j + k] & 7) << 4 * k for k in range(8)) for j in range(8)]


def load_hist(case, dims, mods, packed, reason=0):
    """Histogram stream table with its FORMAT, and the DMA_STATUS read of its result."""
    for index in range(4):
        case.write(rm.DESC_SEL, index << 1)
        offset, stride, size = dims[index] if index < len(dims) else (0, 0, 0)
        case.write(rm.DIM_OFFSET, offset)
        case.write(rm.DIM_STRIDE, stride)
        case.write(rm.DIM_SIZE, size)
        target, param, subtract, displacement, count = mods[index] if index < len(mods) else (0, 0, 0, 0, 0)
        case.write(rm.MOD_CTRL, target | param << 4 | subtract << 8 | count << 16)
        case.write(rm.MOD_DISP, displacement)
    count = len(dims) | len(mods) << 4 | (FORMAT_BIT if packed else 0)
    case.write(rm.DESC_SEL, 0)
    case.write(rm.DESC_COUNT, count)
    case.read(rm.DESC_COUNT, count, 0x177)
    case.write(rm.DMA_LOAD, 0)
    case.idle(16)
    if reason:
        case.read(rm.DMA_STATUS, reason << 8, 0x710)
    else:
        case.read(rm.DMA_STATUS, 1 << 4, 0x710)


def setup_packed(case, dims=ROTATION_DIMS, mods=ROTATION_MODS, packed=True):
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    load_hist(case, dims, mods, packed)
    case.write(rm.DMA_CTRL, 3)


def start_packed(case, profile, dims=ROTATION_DIMS, mods=ROTATION_MODS, hist=None):
    """Start-up, a packed table, the profile and its commit, then ENABLE; hist is preloaded."""
    case.startup()
    case.read(rm.ID, ID_PACKED, 0xFFFFFFFF)
    if hist is not None:
        preload(case, hist)
    case.program_kernel(0, [1, 2, 1], 1)
    setup_packed(case, dims, mods)
    case.program_profile(profile)
    case.commit(reason=0, cfg_id=1)
    case.enable()


def read_dumps(case, lengths):
    """After each frame, its LF shifts and last-dump set, all channels at shift 0."""
    for frame, length in enumerate(lengths):
        case.wait_frames(frame + 1)
        case.read_last_frame()
        read_frame_shifts(case, [0] * 64)
        read_last_dump(case, frame, 1, True, length, shifts=[0] * 64)


def strobe_plusargs(case, elements=4 * SLOT):
    """Every histogram beat of a packed pass has all strobes set."""
    case.plusargs.update({"hist_full_strobes": 1, "hist_addr_lo": f"{HIST_BASE:08x}",
                          "hist_addr_hi": f"{HIST_BASE + 2 * elements:08x}"})


def read_last_dump(case, number, cfg_id, packed, length=None, cut=0, shifts=None, error=0):
    """The last-dump set. Fields the case cannot know are read for the model to judge."""
    case.read(LD_NUMBER, number, 0xFFFFFFFF)
    info = cfg_id | int(packed) << 8 | cut << 9 | error << 10 | 1 << 11
    case.read(LD_INFO, info, 0xFFF)
    case.read(LD_LENGTH, length or 0, 0xFFFF if length else 0)
    words = shift_words(shifts) if shifts is not None else [0] * 8
    for j in range(8):
        case.read(LD_SHIFTS + 4 * j, words[j], 0x77777777 if shifts is not None else 0)


def read_frame_shifts(case, shifts=None):
    """LF_SHIFTS of the hold set, which the LF_NUMBER read of read_last_frame loads."""
    words = shift_words(shifts) if shifts is not None else [0] * 8
    for j in range(8):
        case.read(LF_SHIFTS + 4 * j, words[j], 0x77777777 if shifts is not None else 0)


def preload(case, hist):
    """Counts written into both histogram buffers through the bank RAMs' write ports, while no frame
    runs. The first frame on each buffer afterwards adds its events to them."""
    for channel, row in enumerate(np.asarray(hist).reshape(64, -1)):
        case.ops.append(f"PRELOAD {channel} " + "".join(f"{int(v):04x}" for v in row))


def slot_bytes(memory, slot, beats):
    """Bytes of a slot of the rotation in the final memory image."""
    start = HIST_BASE + 2 * SLOT * slot
    return bytes(memory.get(start + i, 0) for i in range(16 * beats))


def decode_packed(data):
    """Header counts and shifts, bins and length of a packed frame, or a reason it is malformed."""
    bits = np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little").astype(np.int64)

    def field(position, width):
        return int(bits[position:position + width] @ (1 << np.arange(width, dtype=np.int64))) if width else 0

    counts = [field(BEAT_BITS + 16 * s, 16) for s in range(8)]
    shifts = [field(2 * BEAT_BITS + 4 * c, 3) for c in range(64)]
    bins = np.zeros((64, 1024), dtype=np.int64)
    position = 4 * BEAT_BITS
    for channel in range(64):
        for group in range(1024 // GROUP_BINS):
            width = field(position, 5)
            position += 5
            if width > 16:
                return None, f"channel {channel} group {group} has width {width}"
            for j in range(GROUP_BINS):
                bins[channel, GROUP_BINS * group + j] = field(position, width)
                position += width
        position = -(-position // BEAT_BITS) * BEAT_BITS
    trailer = position // BEAT_BITS
    length = field(position + 48, 16)
    if field(position, 48) != field(0, 48) or length != trailer + 1:
        return None, f"trailer at beat {trailer} does not match the header (length {length})"
    return (counts, shifts, bins, length), None


def build(case):
    case.targets = ["drops"]
    strobe_plusargs(case)
    profile = base_profile(dump_interval=1)

    start_packed(case, profile)
    case.scene(range(FRAMES + 3), profile, Scene(ambient=0.0, targets={}))
    read_dumps(case, [PACKED_MIN_BEATS] * FRAMES)
    case.finish()
