import os

from lrp_model import regmap as rm
from lrp_model.gen import base_profile

# REGISTERS
LF_ECC = rm.LF_ECC
LF_UE_MASK_LO = rm.LF_UE_MASK_LO
LF_UE_MASK_HI = rm.LF_UE_MASK_HI
LD_UE_MASK_LO = rm.LD_UE_MASK_LO
LD_UE_MASK_HI = rm.LD_UE_MASK_HI
ECC_STATUS = rm.ECC_STATUS
ECC_CE_COUNT = rm.ECC_CE_COUNT
ECC_UE_COUNT = rm.ECC_UE_COUNT
ECC_UE_CAPTURE = rm.ECC_UE_CAPTURE
ECC_INJECT = rm.ECC_INJECT

STATUS_CE = 1 << rm.ECC_STATUS_CE
STATUS_UE = 1 << rm.ECC_STATUS_UE
STATUS_INJECT_FIRED = 1 << rm.ECC_STATUS_FIRED
IRQ_ECC_CE = 1 << rm.IRQ_ECC_CE
IRQ_ECC_UE = 1 << rm.IRQ_ECC_UE
ALL_IRQS = rm.IRQ_BITS

HIST_BASE = 0x10000000
POINTS_BASE = 0x20000000

# Reads of the ECC registers wait this long after a trailer, because a frame's counts and
# status bits may land as late as the trailer cycle plus 2
SETTLE = 8

# ROWS
DATA_BITS = 64
STORED_BITS = 72
ROWS = 1024
BANKS = 16


def bank_of(channel, bin_index):
    return ((bin_index ^ channel) & 3) << 2 | ((bin_index >> 2 ^ channel >> 2) & 3)


def row_of(channel, bin_index):
    return channel << 4 | bin_index >> 6


def lane_of(bin_index):
    return bin_index >> 4 & 3


def row_bins(bank, row):
    """The channel of a bank row and its four bins, lane 0 first."""
    channel = row >> 4
    low = ((bank >> 2 ^ channel) & 3) | ((bank ^ channel >> 2) & 3) << 2
    return channel, [(row & 15) * 64 + lane * 16 + low for lane in range(4)]


def place(channel, bin_index):
    """(bank, row) of a channel's bin."""
    return bank_of(channel, bin_index), row_of(channel, bin_index)


# CODE
def _weight(value):
    return bin(value).count("1")


_WEIGHT3 = [value for value in range(256) if _weight(value) == 3]
_WEIGHT5 = [value for value in range(256) if _weight(value) == 5]
DATA_COLUMNS = _WEIGHT3 + _WEIGHT5[:8]
ADDR_COLUMNS = _WEIGHT5[8:19]


def column(stored_bit):
    return DATA_COLUMNS[stored_bit] if stored_bit < DATA_BITS else 1 << (stored_bit - DATA_BITS)


def flip_syndrome(*stored_bits):
    syndrome = 0
    for stored_bit in stored_bits:
        syndrome ^= column(stored_bit)
    return syndrome


def address_syndrome(buffer_xor, row_xor):
    syndrome = 0
    delta = buffer_xor << 10 | row_xor
    for k in range(11):
        if delta >> k & 1:
            syndrome ^= ADDR_COLUMNS[k]
    return syndrome


def capture_word(buffer, bank, row, syndrome):
    return 1 << 31 | syndrome << 16 | row << 5 | bank << 1 | buffer


def inject_word(bit_a, bank, row, bit_b=0, double=False, any_row=False, arm=True):
    return (int(arm) << 31 | int(any_row) << 30 | row << 20 | bank << 16 | int(double) << 15 | bit_b << 8
            | bit_a)


# FAULTS AND PEEKS
# Faults go through the case builder into faults.txt, which the model reads too. Peeks only
# compare a stored row with its zero code word (zero) or with any code word (clean), so they
# stay in a file of the testbench's own, in the same form.
def _write_peeks(case, out_dir):
    epoch = 0
    with open(os.path.join(out_dir, "peeks.txt"), "w") as handle:
        for peek_epoch, line in case.peeks:
            if peek_epoch != epoch:
                epoch = peek_epoch
                handle.write(f"E {epoch}\n")
            handle.write(line + "\n")


def peek(case, anchor, index, offset, kind, buffer, bank, row):
    if anchor not in ("release", "sync", "trailer") or kind not in ("zero", "clean"):
        raise ValueError(f"{case.name}: bad peek {anchor} {kind}")
    if not 0 <= buffer < 2 or not 0 <= bank < BANKS or not 0 <= row < ROWS or offset < 0:
        raise ValueError(f"{case.name}: peek outside the histogram: {buffer} {bank} {row} +{offset}")
    if not hasattr(case, "peeks"):
        case.peeks = []
        write_out = case.write_out

        def write_with_peeks(out_dir):
            write_out(out_dir)
            _write_peeks(case, out_dir)

        case.write_out = write_with_peeks
    case.peeks.append((case.epoch, f"{anchor} {index} {offset} {kind} {buffer} {bank} {row} -1 -1"))


def flip(case, anchor, index, offset, buffer, bank, row, first, second=-1):
    case.plant(anchor, index, offset, "flip", buffer, bank, row, first, second)


def address_fault(case, anchor, index, offset, buffer, bank, row, buffer_xor, row_xor):
    case.plant(anchor, index, offset, "fault", buffer, bank, row, buffer_xor, row_xor)


# CHECKS
def read_exact(case, addr, value):
    case.read(addr, value, 0xFFFFFFFF)


def frame_ecc(case, ce, ue, ue_mask=0, dumped=False):
    """The last completed frame's ECC set, read through a fresh hold copy."""
    case.idle(SETTLE)
    case.read(rm.LF_NUMBER)
    read_exact(case, LF_ECC, min(ue, 0xFFFF) << 16 | min(ce, 0xFFFF))
    read_exact(case, LF_UE_MASK_LO, ue_mask & 0xFFFFFFFF)
    read_exact(case, LF_UE_MASK_HI, ue_mask >> 32)
    if dumped:
        read_exact(case, LD_UE_MASK_LO, ue_mask & 0xFFFFFFFF)
        read_exact(case, LD_UE_MASK_HI, ue_mask >> 32)


def totals(case, ce, ue, status, capture=0, irqs=None):
    """Counters, status, capture and the two interrupt bits. Unless the case names them, the
    interrupt bits follow the status bits, for a case that clears neither."""
    case.idle(SETTLE)
    read_exact(case, ECC_CE_COUNT, ce)
    read_exact(case, ECC_UE_COUNT, ue)
    case.read(ECC_STATUS, status, 0x7)
    read_exact(case, ECC_UE_CAPTURE, capture)
    if irqs is None:
        irqs = (IRQ_ECC_CE if status & STATUS_CE else 0) | (IRQ_ECC_UE if status & STATUS_UE else 0)
    case.read(rm.IRQ_STATUS, irqs, IRQ_ECC_CE | IRQ_ECC_UE)


def clear_status(case):
    case.write(ECC_STATUS, STATUS_CE | STATUS_UE | STATUS_INJECT_FIRED)
    case.write(rm.IRQ_STATUS, IRQ_ECC_CE | IRQ_ECC_UE)
    case.read(ECC_STATUS, 0, 0x7)
    read_exact(case, ECC_UE_CAPTURE, 0)
    case.read(rm.IRQ_STATUS, 0, IRQ_ECC_CE | IRQ_ECC_UE)


def setup_dumps(case):
    case.write(rm.DMA_HIST_BASE, HIST_BASE)
    case.write(rm.DMA_POINTS_BASE, POINTS_BASE)
    case.write(rm.DMA_CTRL, 3)


def spread_rows(count, rng, exclude=(), channels=range(64)):
    """`count` distinct (bank, row) pairs at random, none in `exclude`."""
    channels = list(channels)
    taken = set(exclude)
    chosen = []
    while len(chosen) < count:
        bank = int(rng.integers(0, BANKS))
        channel = channels[int(rng.integers(0, len(channels)))]
        row = channel << 4 | int(rng.integers(0, 16))
        if (bank, row) not in taken:
            taken.add((bank, row))
            chosen.append((bank, row))
    return chosen


# FRAMES
# Without dither every slot of a frame starts a whole period after the one before, so each slot
# has a fixed stretch, from QUIET past its trigger to the next trigger, with no update in flight.
# With 24 shots a frame outlasts the readout and processing of the one before, so no boundary is
# held and the readout of a frame is at most a few hundred cycles into its first channels when
# the next boundary comes. The cases read HELD_CYCLES to show it.
PERIOD = 833
SHOTS = 24
QUIET = 650
CLOSE = (SHOTS - 1) * PERIOD + 342 + 40  # boundary to the frame's close C_f
AFTER_CLOSE = CLOSE + 260  # past the close, before the readout can reach channel 2
ROUND_IDLE = 26000  # past the second boundary of a round, well before the third
# A row that the last shot leaves alone holds its final counts from the close on, and the readout
# reads nothing before C_f + 11, so a flip at C_f + 2 lands before its readout whatever the
# readout's pace. A FREE row is flipped 2 cycles after its frame's trailer, once the buffer reads
# FREE and before the next frame on it can send an update.
DRAIN = 2
AFTER_TRAILER = 2


def close_of(frame_profile):
    return (frame_profile.shots - 1) * frame_profile.period_cyc + frame_profile.spad_off + frame_profile.tdc_bound


def last_shot_rows(case, frame, frame_profile):
    return hit_rows(case, frame, [frame_profile.shots - 1], frame_profile.bin_shift)


def spare_last_shot(case, frame, channels, frame_profile):
    """Drops the events of `channels` from the frame's last shot, for rows whose bins the case cannot
    work out (zoom windows)."""
    entry = case.epochs[case.epoch]["shots"][(frame, frame_profile.shots - 1)]
    entry["events"] = [event for event in entry["events"] if event[0] not in channels]


def profile(**fields):
    return base_profile(**{"shots": SHOTS, "dither_enable": 0, "dither_amplitude": 0, **fields})


def never_held(case):
    case.read(rm.HELD_CYCLES, 0, 0xFFFFFFFF)


def quiet(slot):
    return slot * PERIOD + QUIET


def start(case, frame_profile, cfg_id=1, dumps=True, mode=None, kernel=((1, 2, 3, 2, 1), 2), shots=None):
    case.startup()
    case.program_kernel(0, list(kernel[0]), kernel[1])
    if shots is not None:
        case.program_shots(shots)
    if dumps:
        setup_dumps(case)
    if mode is not None:
        case.write(rm.MODE, mode)
    case.program_profile(frame_profile)
    case.commit(reason=0, cfg_id=cfg_id)
    case.write(rm.IRQ_ENABLE, ALL_IRQS)


def two_frames(case, first):
    """Frames `first` and `first` + 1, on buffers 0 and 1, and nothing after them."""
    case.enable()
    case.wait_sync(ROUND_IDLE)
    case.enable(False)
    case.wait_frames(first + 1)


def peak_bin(delay, bin_shift=3):
    return delay >> bin_shift


def hit_rows(case, frame, ordinals, bin_shift=3):
    """(bank, row) of every bin that an event of the given shots of a frame lands in."""
    rows = set()
    for ordinal in ordinals:
        entry = case.epochs[case.epoch]["shots"].get((frame, ordinal))
        if entry is None:
            continue
        for channel, time in entry["events"]:
            rows.add(place(channel, (time - entry["start_time"]) >> bin_shift))
    return rows


# UNCORRECTABLE ERRORS
UE_FRAMES = 8
UE_BITS = ((3, 40), (64, 70), (15, 31))  # data in two lanes, two check bits, two lane tops
SINGLE_CHANNELS = (1, 2, 60)  # single flips beside the first UE


def ue_sequence(case, frame_profile, places, dumped=True, after_frame=None):
    """Continuous frames with a double flip in an accumulating row of frame 1, and before the
    readout of frames 3 and 6, each (channel, bin) of `places` in turn. The capture must hold
    the first UE until ECC_STATUS.UE is cleared and then take the third."""
    (first, _), (second, _), (third, _) = places
    rows = [place(channel, bin_index) for channel, bin_index in places]
    syndromes = [flip_syndrome(*bits) for bits in UE_BITS]
    drain = close_of(frame_profile) + DRAIN
    ecc_faults = (("sync", 1, quiet(0), 1), ("sync", 3, drain, 1), ("sync", 6, drain, 0))
    spare_last_shot(case, 3, [second], frame_profile)
    spare_last_shot(case, 6, [third], frame_profile)
    captures = []
    for (anchor, index, offset, buffer), (bank, row), bits, syndrome in zip(ecc_faults, rows, UE_BITS, syndromes):
        flip(case, anchor, index, offset, buffer, bank, row, *bits)
        captures.append(capture_word(buffer, bank, row, syndrome))
    singles = [place(channel, 64 * channel % 1024) for channel in SINGLE_CHANNELS]
    for stored_bit, (bank, row) in zip((0, 37, 71), singles):
        flip(case, "sync", 1, quiet(0), 1, bank, row, stored_bit)

    case.enable()
    case.wait_frames(2)
    frame_ecc(case, ce=3, ue=1, ue_mask=1 << first, dumped=dumped)
    if after_frame:
        after_frame(case)
    totals(case, ce=3, ue=1, status=STATUS_CE | STATUS_UE, capture=captures[0])

    # the capture holds through a second UE
    case.wait_frames(4)
    frame_ecc(case, ce=0, ue=1, ue_mask=1 << second, dumped=dumped)
    if after_frame:
        after_frame(case)
    totals(case, ce=3, ue=2, status=STATUS_CE | STATUS_UE, capture=captures[0])

    # clearing UE lets the next UE be captured
    clear_status(case)

    case.wait_frames(7)
    frame_ecc(case, ce=0, ue=1, ue_mask=1 << third, dumped=dumped)
    if after_frame:
        after_frame(case)
    totals(case, ce=3, ue=3, status=STATUS_UE, capture=captures[2], irqs=IRQ_ECC_UE)

    case.write(rm.COUNTER_CLEAR, 1)
    read_exact(case, ECC_CE_COUNT, 0)
    read_exact(case, ECC_UE_COUNT, 0)
    case.read(ECC_STATUS, STATUS_UE, 0x7)
    case.wait_frames(UE_FRAMES)
    frame_ecc(case, ce=0, ue=0, dumped=dumped)
    if after_frame:
        after_frame(case)
    never_held(case)
    case.read_last_frame()
    case.finish()
