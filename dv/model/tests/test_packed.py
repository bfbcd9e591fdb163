import numpy as np
import pytest

from lrp_model import dma, packed, regmap as rm
from lrp_model.dma import check_load
from lrp_model.packed import Header, PackedError, decode_frame, pack_frame

ROTATION_SLOT = 67584


# HAND-BUILT FRAMES
class BitWriter:
    """Stream bits one at a time, bit 0 of beat 0 first, as the format describes them."""

    def __init__(self):
        self.bits = []

    def field(self, value, width):
        self.bits += [value >> i & 1 for i in range(width)]

    def pad(self):
        self.bits += [0] * (-len(self.bits) % 128)

    def beat(self, value):
        assert len(self.bits) % 128 == 0
        self.field(value, 128)

    def image(self):
        assert len(self.bits) % 128 == 0
        return bytes(sum(self.bits[8 * n + i] << i for i in range(8)) for n in range(len(self.bits) // 8))


def sample_header(**fields):
    values = dict(cfg_id=0xA5, frame_number=0x12345678, profile_b=1, zoom=1, adapt=2, spatial=1, pileup=1,
                  fine_pileup=1, bin_shift=5, zoom_shift=3, shots=0xBEEF, fired=tuple(range(100, 108)),
                  shifts=tuple(c % 8 for c in range(64)))
    values.update(fields)
    return Header(**values)


def hand_image(bins, header):
    writer = BitWriter()
    beat0 = (1 | header.cfg_id << 8 | header.frame_number << 16 | header.profile_b << 48 | header.zoom << 49
             | header.adapt << 50 | header.spatial << 52 | header.pileup << 53 | header.fine_pileup << 54
             | header.bin_shift << 56 | header.zoom_shift << 60 | 64 << 64 | 1024 << 80 | header.shots << 96)
    writer.beat(beat0)
    for count in header.fired:
        writer.field(count, 16)
    for shift in header.shifts:
        writer.field(shift, 3)
        writer.field(0, 1)
    for channel in range(64):
        for group in range(64):
            counts = [int(v) for v in bins[channel][16 * group:16 * group + 16]]
            width = 0
            for value in counts:
                width = max(width, value.bit_length())
            writer.field(width, 5)
            for value in counts:
                writer.field(value, width)
        writer.pad()
    length = len(writer.bits) // 128 + 1
    writer.beat(1 | header.cfg_id << 8 | header.frame_number << 16 | length << 48)
    return writer.image()


def width_pattern():
    """Every width from 0 to 16 in many groups, with the top bit set in one count of each group."""
    rng = np.random.default_rng(7)
    bins = np.zeros((64, 1024), dtype=np.int64)
    for channel in range(64):
        for group in range(64):
            width = (channel + group) % 17
            if width:
                counts = rng.integers(0, 1 << width, size=16)
                counts[rng.integers(0, 16)] |= 1 << (width - 1)
                bins[channel, 16 * group:16 * group + 16] = counts
    return bins


def test_zero_frame_is_197_beats_and_matches_hand_build():
    bins = np.zeros((64, 1024), dtype=np.int64)
    header = sample_header()
    image = pack_frame(bins, header)
    assert len(image) == 197 * 16 == packed.MIN_BEATS * 16
    assert image == hand_image(bins, header)
    trailer = int.from_bytes(image[-16:], "little")
    assert trailer == 1 | 0xA5 << 8 | 0x12345678 << 16 | 197 << 48


def test_worst_case_equals_the_bound():
    bins = np.full((64, 1024), 0xFFFF, dtype=np.int64)
    image = pack_frame(bins, sample_header())
    assert len(image) == packed.MAX_BEATS * 16 == 8389 * 16
    assert len(image) // 2 == 67112
    assert image == hand_image(bins, sample_header())
    # a group of width 16 with one saturated count is the same size as a group of all 0xFFFF
    sparse = np.zeros((64, 1024), dtype=np.int64)
    sparse[:, ::16] = 0x8000
    assert packed.packed_length(sparse) == 8389


def test_every_width_matches_hand_build():
    bins = width_pattern()
    assert set(packed.group_widths(bins).reshape(-1)) == set(range(17))
    header = sample_header()
    assert pack_frame(bins, header) == hand_image(bins, header)


def test_header_bit_positions():
    header = sample_header()
    beats = packed.header_beats(header)
    assert beats[0] & 0xFF == 1
    assert beats[0] >> 8 & 0xFF == 0xA5
    assert beats[0] >> 16 & 0xFFFFFFFF == 0x12345678
    assert [beats[0] >> bit & 1 for bit in (48, 49, 52, 53, 54)] == [1, 1, 1, 1, 1]
    assert beats[0] >> 50 & 3 == 2 and beats[0] >> 56 & 7 == 5 and beats[0] >> 60 & 3 == 3
    assert beats[0] >> 64 & 0xFFFF == 64 and beats[0] >> 80 & 0xFFFF == 1024 and beats[0] >> 96 & 0xFFFF == 0xBEEF
    assert beats[0] >> 112 == 0 and not beats[0] & packed.HEADER_RESERVED
    assert all(beats[1] >> (16 * s) & 0xFFFF == 100 + s for s in range(8))
    # beats 2 and 3 read as 32-bit words have the ADAPT_STATE layout
    words = [(beats[2 + j // 4] >> (32 * (j % 4))) & 0xFFFFFFFF for j in range(8)]
    assert words == [sum((8 * j + k) % 8 << (4 * k) for k in range(8)) for j in range(8)]


def test_element_order_is_raw_byte_order():
    bins = np.zeros((64, 1024), dtype=np.int64)
    image = pack_frame(bins, sample_header())
    elements = packed.image_elements(image)
    assert elements[0] == 1 | 0xA5 << 8
    assert elements[1] == 0x5678 and elements[2] == 0x1234


# DECODER
@pytest.mark.parametrize("seed", range(6))
def test_round_trip_random(seed):
    rng = np.random.default_rng(seed)
    level = [0.01, 0.3, 2.0, 40.0, 3000.0, 0][seed]
    bins = rng.poisson(level, size=(64, 1024)) if level else rng.integers(0, 1 << 16, size=(64, 1024))
    bins = np.minimum(bins, 0xFFFF)
    bins[rng.integers(0, 64, 20), rng.integers(0, 1024, 20)] = 0xFFFF
    header = sample_header(frame_number=int(rng.integers(0, 1 << 32)), cfg_id=int(rng.integers(0, 256)))
    image = pack_frame(bins, header)
    decoded = decode_frame(image + bytes(16 * int(rng.integers(0, 300))))
    assert np.array_equal(decoded.bins, bins)
    assert decoded.header == header
    assert decoded.length == len(image) // 16 == packed.packed_length(bins)
    assert pack_frame(decoded.bins, decoded.header) == image


def refused(image):
    with pytest.raises(PackedError) as error:
        decode_frame(image)
    return error.value.code


def set_bit(image, bit, value=None):
    """The image with one bit flipped, or forced to `value`."""
    data = bytearray(image)
    old = data[bit // 8] >> bit % 8 & 1
    new = 1 - old if value is None else value
    data[bit // 8] = data[bit // 8] & ~(1 << bit % 8) | new << bit % 8
    return bytes(data)


def test_truncated_frames_refused():
    bins = np.random.default_rng(3).poisson(1.0, size=(64, 1024))
    image = pack_frame(bins, sample_header())
    for size in (0, 15, 16, 63, 64, 200, len(image) // 2, len(image) - 16, len(image) - 1):
        assert refused(image[:size]) == packed.TRUNCATED


def test_bad_header_refused():
    image = pack_frame(np.zeros((64, 1024), dtype=np.int64), sample_header())
    assert refused(set_bit(image, 1)) == packed.BAD_VERSION
    assert refused(set_bit(image, 70)) == packed.BAD_HEADER  # channel count
    assert refused(set_bit(image, 81)) == packed.BAD_HEADER  # bins per channel
    for bit in (55, 59, 62, 63, 112, 127):
        assert refused(set_bit(image, bit)) == packed.BAD_HEADER
    assert refused(set_bit(image, 256 + 4 * 9 + 3)) == packed.BAD_HEADER


def test_width_above_16_refused():
    image = pack_frame(np.zeros((64, 1024), dtype=np.int64), sample_header())
    for width in range(17, 32):
        data = image
        for i in range(5):
            data = set_bit(data, 512 + 5 * 7 + i, width >> i & 1)
        assert refused(data) == packed.BAD_WIDTH


def test_wider_than_needed_refused():
    bins = np.zeros((64, 1024), dtype=np.int64)
    bins[0, :16] = 3
    image = pack_frame(bins, sample_header())
    # width 2 becomes 3 with the top bit of every count clear, which shifts the walk by 16 bits
    writer = BitWriter()
    writer.bits = list(np.unpackbits(np.frombuffer(image, dtype=np.uint8), bitorder="little")[:512])
    writer.field(3, 5)
    for _ in range(16):
        writer.field(3, 3)
    rest = np.unpackbits(np.frombuffer(image, dtype=np.uint8), bitorder="little")[512 + 5 + 32:]
    writer.bits += list(rest)
    writer.pad()
    assert refused(writer.image()) == packed.BAD_WIDTH


def test_padding_refused():
    image = pack_frame(np.zeros((64, 1024), dtype=np.int64), sample_header())
    assert refused(set_bit(image, 512 + 320)) == packed.BAD_PADDING


def test_trailer_refusals():
    header = sample_header()
    image = pack_frame(np.zeros((64, 1024), dtype=np.int64), header)
    last = 8 * (len(image) - 16)
    assert refused(set_bit(image, last + 20)) == packed.STALE_TRAILER  # frame number
    assert refused(set_bit(image, last + 9)) == packed.STALE_TRAILER  # ID
    assert refused(set_bit(image, last + 100)) == packed.STALE_TRAILER  # reserved
    assert refused(set_bit(image, last + 48)) == packed.LENGTH_MISMATCH


def test_stale_trailer_of_an_older_longer_frame():
    rng = np.random.default_rng(11)
    older = pack_frame(rng.poisson(5.0, size=(64, 1024)), sample_header(frame_number=40))
    newer_bins = rng.poisson(0.05, size=(64, 1024))
    newer = pack_frame(newer_bins, sample_header(frame_number=44))
    assert len(newer) < len(older)
    slot = newer + older[len(newer):]
    decoded = decode_frame(slot)
    assert decoded.header.frame_number == 44 and np.array_equal(decoded.bins, newer_bins)
    # the newer frame lost its trailer beat: the walk ends on the older frame's bits
    assert refused(newer[:-16] + older[len(newer) - 16:]) == packed.STALE_TRAILER
    # and the older trailer, moved to where the walk ends, is still refused
    moved = newer[:-16] + older[-16:] + older[len(newer):]
    assert refused(moved) == packed.STALE_TRAILER


# LOAD CHECK
def staging(dims, mods=(), fmt=rm.FORMAT_PACKED):
    entries = [list(d) for d in dims] + [[0, 0, 0]] * (4 - len(dims))
    ctrl = [[m[0] | m[1] << 4 | m[2] << 8 | m[4] << 16, m[3]] for m in mods]
    return {"count": len(dims) | len(mods) << 4, "dims": entries, "mods": ctrl + [[0, 0]] * (4 - len(mods)),
            "format": fmt}


ROTATION = ([(0, 1, 1024), (0, 1024, 66)], [(1, 0, 0, ROTATION_SLOT, 4)])


def test_alignment_refusals():
    assert check_load(0, staging(*ROTATION)) == dma.REASON_NONE
    assert check_load(0, staging([(0, 1, 0)])) == dma.REASON_NONE  # size 0 is 65,536
    cases = [
        staging([(0, 1, 1020), (0, 1024, 66)]),  # dimension 0 size
        staging([(4, 1, 1024), (0, 1024, 66)]),  # dimension 0 offset
        staging([(0, 1, 1024), (2, 1024, 66)]),  # dimension 1 offset
        staging([(0, 1, 1024), (0, 1028, 66)]),  # stride
        staging([(0, 1, 1024), (0, 1024, 4), (0, 65540, 2)]),  # outer stride
        staging([(0, 1, 1024), (0, -1020 & 0xFFFFFFFF, 4)]),  # negative stride
        staging(ROTATION[0], [(1, 0, 0, 67580, 4)]),  # offset displacement
        staging(ROTATION[0], [(1, 1, 1, 12, 4)]),  # stride displacement
        staging([(0, 1, 1024), (0, 1024, 4), (0, 8192, 2), (0, 16384, 2)], [(3, 0, 0, 4, 2)]),
    ]
    for entry in cases:
        assert check_load(0, entry) == dma.REASON_PACKED_ALIGN
        entry["format"] = rm.FORMAT_RAW
        assert check_load(0, entry) == dma.REASON_NONE
    # size displacements do not move lines, and unused entries past the counts are not judged
    assert check_load(0, staging(ROTATION[0], [(1, 2, 0, 3, 4)])) == dma.REASON_NONE
    entry = staging([(0, 1, 1024)])
    entry["dims"][1] = [3, 5, 7]
    entry["mods"][0] = [1, 3]
    assert check_load(0, entry) == dma.REASON_NONE


def test_alignment_is_checked_last():
    assert check_load(0, staging([(4, 2, 1020)])) == dma.REASON_INNER_STRIDE
    assert check_load(0, staging([(4, 1, 4)])) == dma.REASON_INNER_SIZE
    assert check_load(0, staging([(4, 1, 1020)], [(0, 0, 0, 3, 1)])) == dma.REASON_MOD_TARGET
    point = staging([(3, 1, 255)], [(0, 0, 0, 3, 2)])
    assert check_load(1, point) == dma.REASON_NONE


def test_desc_count_format_field():
    shadow = rm.Shadow()
    shadow.write(rm.DESC_SEL, 0)
    shadow.write(rm.DESC_COUNT, 0x1FF)
    assert shadow.read_static(rm.DESC_COUNT) == 0x177
    assert shadow.staging[0]["format"] == rm.FORMAT_PACKED
    shadow.write(rm.DESC_SEL, 1)
    shadow.write(rm.DESC_COUNT, 0x112)
    assert shadow.read_static(rm.DESC_COUNT) == 0x12
    assert shadow.staging[1]["format"] == rm.FORMAT_RAW
    assert dma.default_staging(0)["format"] == rm.FORMAT_RAW


def test_new_registers():
    shadow = rm.Shadow()
    assert rm.ID_VALUE == 0x4C525015
    for addr in [rm.LD_NUMBER, rm.LD_INFO, rm.LD_LENGTH] + [rm.LD_SHIFTS + 4 * j for j in range(8)] \
            + [rm.LF_SHIFTS + 4 * j for j in range(8)]:
        assert addr in rm.ALL_REGS and shadow.access_error(addr, 0)
    assert 0x28C not in rm.ALL_REGS
    assert not shadow.access_error(rm.DMA_STATUS, 1 << 17)


# LAYOUT
class DumpStub:
    """What a pass needs of a frame: its number and its elements in either format."""

    def __init__(self, number, bins, header):
        self.number = number
        self.bins = bins
        self.image = pack_frame(bins, header)

    def dump_values(self, dump_format):
        if dump_format == rm.FORMAT_PACKED:
            return packed.image_elements(self.image)
        return dma.hist_elements(self.bins)


def run_passes(entry, frames, base=0x40000000):
    """Passes of the histogram stream on one table, as the replay builds them, applied to memory."""
    from lrp_model.replay import Replay
    table = [(0, 0, entry)]
    work = [(frame, 0, None) for frame in frames]
    replay = Replay.__new__(Replay)
    epoch = type("EpochStub", (), {"index": 0})()
    passes = replay.run_stream(epoch, 0, work, table, [1] * len(frames), [(0, 0, base)], [1] * len(frames))
    memory = {}
    for dma_pass in passes:
        for address, value in zip(dma_pass["addresses"], dma_pass["values"]):
            if address is not None:
                memory[address] = value & 0xFF
                memory[address + 1] = value >> 8
    return passes, memory


def slot_bytes(memory, start, elements):
    return bytes(memory.get(start + n, 0) for n in range(2 * elements))


def frame_bins(seed, level):
    rng = np.random.default_rng(seed)
    return np.minimum(rng.poisson(level, size=(64, 1024)), 0xFFFF)


def test_cut_rule():
    frames = [DumpStub(0, frame_bins(1, 3.0), sample_header(frame_number=0)),
              DumpStub(1, frame_bins(2, 0.01), sample_header(frame_number=1))]
    # 1,024 x 4 elements hold the short frame but not the long one
    short = staging([(0, 1, 1024), (0, 1024, 4)], [(1, 0, 0, 4096, 2)])
    assert check_load(0, short) == dma.REASON_NONE
    passes, memory = run_passes(short, frames)
    assert len(frames[0].image) // 2 > 4096 > len(frames[1].image) // 2
    assert passes[0]["cut"] and not passes[1]["cut"]
    assert passes[0]["length"] == len(frames[0].image) // 16
    assert sum(a is not None for a in passes[0]["addresses"]) == 4096
    # the second pass starts with the modifier advanced once, in the next slot
    assert passes[1]["addresses"][0] == 0x40000000 + 2 * 4096
    with pytest.raises(PackedError) as error:
        decode_frame(slot_bytes(memory, 0x40000000, 4096))
    assert error.value.code == packed.TRUNCATED
    decoded = decode_frame(slot_bytes(memory, 0x40000000 + 8192, 4096))
    assert np.array_equal(decoded.bins, frames[1].bins)
    # a raw frame on the same short pattern is never flagged
    raw = dict(short, format=rm.FORMAT_RAW)
    raw_passes, _ = run_passes(raw, frames)
    assert not raw_passes[0]["cut"] and raw_passes[0]["length"] == 8192


def test_long_rule():
    frames = [DumpStub(n, frame_bins(10 + n, [0.02, 1.0, 0.0][n]), sample_header(frame_number=n)) for n in range(3)]
    # one dimension of 65,536 elements with a modifier that moves it on by a slot each pass
    long_table = staging([(0, 1, 0), (0, 0, 1)], [(1, 0, 0, 1 << 17, 3)])
    passes, memory = run_passes(long_table, frames)
    for number, (frame, dma_pass) in enumerate(zip(frames, passes)):
        used = [a for a in dma_pass["addresses"] if a is not None]
        assert len(used) == len(frame.image) // 2 and not dma_pass["cut"]
        assert used[0] == 0x40000000 + (number << 18)
        assert decode_frame(slot_bytes(memory, used[0], 1 << 16)).header.frame_number == number


def test_rotation_through_four_slots():
    """The example of the specification, read back after later dumps of other lengths."""
    entry = staging(*ROTATION)
    assert check_load(0, entry) == dma.REASON_NONE
    levels = [5.0, 0.01, 30.0, 0.3, 0.02, 2.0, 0.0, 100.0, 0.05, 0.5]
    frames = [DumpStub(n, frame_bins(20 + n, level), sample_header(frame_number=n)) for n, level in enumerate(levels)]
    passes, memory = run_passes(entry, frames)
    assert not any(p["cut"] for p in passes)
    stale = 0
    for slot in range(4):
        start = 0x40000000 + 2 * ROTATION_SLOT * slot
        mine = [f for f in frames if f.number % 4 == slot]
        newest = mine[-1]
        stale += any(len(f.image) > len(newest.image) for f in mine[:-1])
        decoded = decode_frame(slot_bytes(memory, start, ROTATION_SLOT))
        assert decoded.header.frame_number == newest.number
        assert np.array_equal(decoded.bins, newest.bins)
        assert decoded.length == len(newest.image) // 16
    assert stale >= 2  # most slots hold an older, longer frame's tail past the newest frame
    # frames written to the slot earlier decode from their own pass's bytes as the bus carried them
    for frame, dma_pass in zip(frames, passes):
        assert dma_pass["addresses"][0] == 0x40000000 + 2 * ROTATION_SLOT * (frame.number % 4)


# PRELOADED BUFFERS
def test_preload_goes_to_the_first_frame_on_each_buffer(tmp_path):
    from types import SimpleNamespace

    from lrp_model.casefiles import parse_apb_preloads
    from lrp_model.check import Log
    from lrp_model.replay import Replay

    counts = [(7 * n) & 0xFFFF for n in range(1024)]
    script = tmp_path / "apb.txt"
    script.write_text("R 000 4c525014 ffffffff\nPRELOAD 5 " + "".join(f"{v:04x}" for v in counts) + "\nEND\n")
    preloads = parse_apb_preloads(str(script))
    assert preloads == [[(5, counts)]]
    log = Log("preload")
    replay = Replay.__new__(Replay)
    replay.apb_preloads = preloads
    replay.log = log
    replay.obs = SimpleNamespace(preloads=[(1000, 5)])
    frames = [SimpleNamespace(buffer=n % 2, boundary=2000 + 500 * n) for n in range(4)]
    epoch = SimpleNamespace(index=0, high=0, end=float("inf"), frames=frames)
    base = np.ones((64, 1024), dtype=np.int64)
    for frame in frames:
        hist = replay.preloaded(epoch, frame, base)
        expected = base.copy()
        if frame.boundary < 3000:
            expected[5] = np.minimum(1 + np.array(counts), 0xFFFF)
        assert np.array_equal(hist, expected)
    assert not log.failures
    replay.obs = SimpleNamespace(preloads=[(1000, 6)])
    replay.preloaded(epoch, frames[0], base)
    assert log.failures
