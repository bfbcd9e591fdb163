from dataclasses import dataclass, field

import numpy as np

VERSION = 1
CHANNELS = 64
BINS = 1024
GROUP_BINS = 16
GROUPS = BINS // GROUP_BINS
WIDTH_BITS = 5
BEAT_BITS = 128
BEAT_BYTES = 16
BEAT_ELEMENTS = 8
HEADER_BEATS = 4
MIN_BEATS = 197
MAX_BEATS = 8389
RAW_BEATS = 8192
MAX_WIDTH = 16

FORMAT_RAW = 0
FORMAT_PACKED = 1

# DECODER REFUSALS
# Each code is one of the specification's checks: TRUNCATED is OVERRUN, BAD_VERSION and BAD_HEADER
# are HEADER, STALE_TRAILER and LENGTH_MISMATCH are TRAILER.
TRUNCATED = 1
BAD_VERSION = 2
BAD_HEADER = 3
BAD_WIDTH = 4
BAD_PADDING = 5
STALE_TRAILER = 6
LENGTH_MISMATCH = 7
ERROR_NAMES = {TRUNCATED: "truncated", BAD_VERSION: "bad version", BAD_HEADER: "bad header",
               BAD_WIDTH: "bad width", BAD_PADDING: "padding set", STALE_TRAILER: "stale trailer",
               LENGTH_MISMATCH: "length mismatch"}

# Header beat 0 bits that hold no field
HEADER_RESERVED = (1 << 55 | 1 << 59 | 3 << 62 | 0xFFFF << 112)


@dataclass
class Header:
    cfg_id: int = 0
    frame_number: int = 0
    profile_b: int = 0
    zoom: int = 0
    adapt: int = 0
    spatial: int = 0
    pileup: int = 0
    fine_pileup: int = 0
    bin_shift: int = 0
    zoom_shift: int = 0
    shots: int = 0
    fired: tuple = (0,) * 8  # count[s] of the frame's close
    shifts: tuple = (0,) * CHANNELS
    version: int = VERSION
    channels: int = CHANNELS
    bins: int = BINS


@dataclass
class Decoded:
    header: Header
    bins: np.ndarray  # 64 x 1,024 counts
    length: int  # beats from header beat 0 to the trailer
    widths: np.ndarray = field(default=None)  # 64 x 64 group widths


class PackedError(Exception):
    def __init__(self, code, message, channels=0, bins=None):
        super().__init__(f"{ERROR_NAMES[code]}: {message}")
        self.code = code
        self.channels = channels  # channels decoded before the refusal
        self.bins = bins


def header_from_frame(snapshot, fired):
    profile = snapshot.profile
    return Header(cfg_id=snapshot.cfg_id, frame_number=snapshot.frame_number & 0xFFFFFFFF,
                  profile_b=int(snapshot.profile_b), zoom=int(snapshot.zoom), adapt=profile.adapt,
                  spatial=profile.spatial, pileup=profile.pileup_enable, fine_pileup=profile.fine_pileup,
                  bin_shift=profile.bin_shift, zoom_shift=profile.zoom_shift, shots=profile.shots,
                  fired=tuple(fired), shifts=tuple(snapshot.shifts))


# HEADER AND TRAILER BEATS
def header_beats(header):
    beat0 = (header.version & 0xFF
             | (header.cfg_id & 0xFF) << 8
             | (header.frame_number & 0xFFFFFFFF) << 16
             | (header.profile_b & 1) << 48
             | (header.zoom & 1) << 49
             | (header.adapt & 3) << 50
             | (header.spatial & 1) << 52
             | (header.pileup & 1) << 53
             | (header.fine_pileup & 1) << 54
             | (header.bin_shift & 7) << 56
             | (header.zoom_shift & 3) << 60
             | (header.channels & 0xFFFF) << 64
             | (header.bins & 0xFFFF) << 80
             | (header.shots & 0xFFFF) << 96)
    beat1 = 0
    for shift, count in enumerate(header.fired):
        beat1 |= (count & 0xFFFF) << (16 * shift)
    shifts = 0
    for channel, shift in enumerate(header.shifts):
        shifts |= (shift & 7) << (4 * channel)
    return [beat0, beat1, shifts & ((1 << BEAT_BITS) - 1), shifts >> BEAT_BITS]


def trailer_beat(header, length):
    return header.version & 0xFF | (header.cfg_id & 0xFF) << 8 | (header.frame_number & 0xFFFFFFFF) << 16 \
        | (length & 0xFFFF) << 48


def parse_header(beats):
    beat0, beat1, shifts_low, shifts_high = beats
    shifts = shifts_low | shifts_high << BEAT_BITS
    header = Header(version=beat0 & 0xFF, cfg_id=beat0 >> 8 & 0xFF, frame_number=beat0 >> 16 & 0xFFFFFFFF,
                    profile_b=beat0 >> 48 & 1, zoom=beat0 >> 49 & 1, adapt=beat0 >> 50 & 3,
                    spatial=beat0 >> 52 & 1, pileup=beat0 >> 53 & 1, fine_pileup=beat0 >> 54 & 1,
                    bin_shift=beat0 >> 56 & 7, zoom_shift=beat0 >> 60 & 3, channels=beat0 >> 64 & 0xFFFF,
                    bins=beat0 >> 80 & 0xFFFF, shots=beat0 >> 96 & 0xFFFF,
                    fired=tuple(beat1 >> (16 * s) & 0xFFFF for s in range(8)),
                    shifts=tuple(shifts >> (4 * c) & 7 for c in range(CHANNELS)))
    spare_shift_bits = any(shifts >> (4 * c + 3) & 1 for c in range(CHANNELS))
    return header, bool(beat0 & HEADER_RESERVED) or spare_shift_bits


def beat_bytes(beat):
    return beat.to_bytes(BEAT_BYTES, "little")


# CHANNEL BLOCKS
def group_widths(bins):
    """Width of every group: the bit length of the OR of its 16 counts."""
    groups = np.asarray(bins, dtype=np.uint32).reshape(CHANNELS, GROUPS, GROUP_BINS)
    merged = np.bitwise_or.reduce(groups, axis=2)
    widths = np.zeros(merged.shape, dtype=np.int64)
    for bit in range(MAX_WIDTH):
        widths[(merged >> bit) != 0] = bit + 1
    return widths


def block_bits(counts, widths):
    """Bits of one channel's block, padded to whole beats, bit 0 first."""
    counts = np.asarray(counts, dtype=np.uint32).reshape(GROUPS, GROUP_BINS)
    values = np.concatenate([widths[:, None], counts], axis=1).reshape(-1)
    lengths = np.concatenate([np.full((GROUPS, 1), WIDTH_BITS), np.repeat(widths[:, None], GROUP_BINS, axis=1)],
                             axis=1).reshape(-1)
    positions = np.arange(MAX_WIDTH)
    bits = (values[:, None] >> positions) & 1
    stream = bits[positions[None, :] < lengths[:, None]].astype(np.uint8)
    padding = -len(stream) % BEAT_BITS
    return np.concatenate([stream, np.zeros(padding, dtype=np.uint8)])


def block_beats(widths):
    """Beats of each channel's block from its group widths."""
    bits = GROUPS * WIDTH_BITS + GROUP_BINS * np.asarray(widths).sum(axis=-1)
    return -(-bits // BEAT_BITS)


def packed_length(bins):
    return HEADER_BEATS + int(block_beats(group_widths(bins)).sum()) + 1


def pack_frame(bins, header):
    """Packed image of one frame as bytes, beat 0 first, each beat little endian."""
    bins = np.asarray(bins).reshape(CHANNELS, BINS)
    if bins.min() < 0 or bins.max() > 0xFFFF:
        raise ValueError("bin counts must fit in 16 bits")
    widths = group_widths(bins)
    blocks = np.concatenate([block_bits(bins[c], widths[c]) for c in range(CHANNELS)])
    body = np.packbits(blocks, bitorder="little").tobytes()
    length = HEADER_BEATS + len(body) // BEAT_BYTES + 1
    head = b"".join(beat_bytes(beat) for beat in header_beats(header))
    return head + body + beat_bytes(trailer_beat(header, length))


def image_elements(image):
    """16-bit elements of a packed image in stream order."""
    return [int(v) for v in np.frombuffer(image, dtype="<u2")]


# DECODER
def decode_frame(data):
    """Bins and header of a packed frame at the start of `data`, the whole beats of a slot, which may
    run on past the frame. Raises PackedError at the first check that fails, in walk order."""
    data = bytes(data)
    beats = len(data) // BEAT_BYTES
    if beats < 1:
        raise PackedError(TRUNCATED, "no header beat 0")
    beat0 = int.from_bytes(data[:BEAT_BYTES], "little")
    if beat0 & 0xFF != VERSION:
        raise PackedError(BAD_VERSION, f"version {beat0 & 0xFF}")
    if beat0 >> 64 & 0xFFFF != CHANNELS or beat0 >> 80 & 0xFFFF != BINS or beat0 & HEADER_RESERVED:
        raise PackedError(BAD_HEADER, f"{beat0 >> 64 & 0xFFFF} channels of {beat0 >> 80 & 0xFFFF} bins, "
                                      f"reserved bits {beat0 & HEADER_RESERVED:x}")
    if beats < HEADER_BEATS:
        raise PackedError(TRUNCATED, f"{beats} beats hold no whole header")
    header, reserved = parse_header([int.from_bytes(data[BEAT_BYTES * b:BEAT_BYTES * (b + 1)], "little")
                                     for b in range(HEADER_BEATS)])
    if reserved:
        raise PackedError(BAD_HEADER, "a spare bit of the shifts is set")
    bits = np.unpackbits(np.frombuffer(data[:beats * BEAT_BYTES], dtype=np.uint8), bitorder="little")
    weights = 1 << np.arange(MAX_WIDTH, dtype=np.int64)
    bins = np.zeros((CHANNELS, BINS), dtype=np.int64)
    widths = np.zeros((CHANNELS, GROUPS), dtype=np.int64)
    position = HEADER_BEATS * BEAT_BITS
    for channel in range(CHANNELS):
        for group in range(GROUPS):
            where = f"channel {channel} group {group}"
            if position + WIDTH_BITS > len(bits):
                raise PackedError(TRUNCATED, f"ends in the width of {where}", channel, bins)
            width = int(bits[position:position + WIDTH_BITS] @ weights[:WIDTH_BITS])
            position += WIDTH_BITS
            if width > MAX_WIDTH:
                raise PackedError(BAD_WIDTH, f"width {width} in {where}", channel, bins)
            widths[channel, group] = width
            if width:
                span = GROUP_BINS * width
                if position + span > len(bits):
                    raise PackedError(TRUNCATED, f"ends in the counts of {where}", channel, bins)
                counts = bits[position:position + span].reshape(GROUP_BINS, width) @ weights[:width]
                if not np.any(counts >> (width - 1)):
                    raise PackedError(BAD_WIDTH, f"width {width} in {where} is more than its counts need",
                                      channel, bins)
                bins[channel, GROUP_BINS * group:GROUP_BINS * (group + 1)] = counts
                position += span
        padding = -position % BEAT_BITS
        if bits[position:position + padding].any():
            raise PackedError(BAD_PADDING, f"after channel {channel}", channel, bins)
        position += padding
    walked = position // BEAT_BITS + 1
    if beats < walked:
        raise PackedError(TRUNCATED, f"the trailer beat {walked - 1} lies past the slot's {beats} beats",
                          CHANNELS, bins)
    trailer = int.from_bytes(data[BEAT_BYTES * (walked - 1):BEAT_BYTES * walked], "little")
    if trailer & ~(0xFFFF << 48) != trailer_beat(header, 0):
        raise PackedError(STALE_TRAILER, f"beat {walked - 1} is no trailer of frame {header.frame_number} "
                                         f"ID {header.cfg_id}", CHANNELS, bins)
    length = trailer >> 48 & 0xFFFF
    if length != walked:
        raise PackedError(LENGTH_MISMATCH, f"trailer gives {length} beats, the walk {walked}", CHANNELS, bins)
    return Decoded(header=header, bins=bins, length=walked, widths=widths)
