from itertools import combinations

DATA_BITS = 64
CHECK_BITS = 8
WORD_BITS = DATA_BITS + CHECK_BITS
ADDR_BITS = 11  # row in bits 9:0, buffer in bit 10
ROW_BITS = 10
LANES = 4
LANE_BITS = 16
NUM_BANKS = 16
BANK_ROWS = 1 << ROW_BITS
DATA_MASK = (1 << DATA_BITS) - 1
INJECT_INDEX_LIMIT = 128  # BIT_A and BIT_B are 7 bits wide

CLEAN, CORRECTED, UNCORRECTABLE = "clean", "CE", "UE"


# COLUMNS
def weight_columns(weight):
    return [value for value in range(256) if bin(value).count("1") == weight]


DATA_COLUMNS = weight_columns(3) + weight_columns(5)[:8]
ADDR_COLUMNS = weight_columns(5)[8:8 + ADDR_BITS]
CHECK_COLUMNS = [1 << j for j in range(CHECK_BITS)]
STORED_COLUMNS = DATA_COLUMNS + CHECK_COLUMNS  # column of stored bit i, 0 to 71
SYNDROME_BIT = {column: bit for bit, column in enumerate(STORED_COLUMNS)}


# ROWS
def ecc_address(buffer, row):
    return (buffer & 1) << ROW_BITS | row & (BANK_ROWS - 1)


def bank_of(channel, bin_index):
    """Bank hash of lrp_pkg: bits 3:2 from the low bin bits, bits 1:0 from the next two."""
    high = (bin_index & 3) ^ (channel & 3)
    low = (bin_index >> 2 & 3) ^ (channel >> 2 & 3)
    return high << 2 | low


def locate(channel, bin_index):
    """(bank, row, lane) of a bin."""
    return bank_of(channel, bin_index), channel << 4 | bin_index >> 6, bin_index >> 4 & 3


def row_bins(bank, row):
    """(channel, bins of lanes 0 to 3) held by a bank row."""
    channel = row >> 4
    block = (row & 15) << 6
    for low in range(16):
        if bank_of(channel, low) == bank:
            return channel, [block + low + 16 * lane for lane in range(LANES)]
    raise ValueError(f"no bin of channel {channel} in bank {bank}")


def pack_lanes(counts):
    return sum((count & 0xFFFF) << (LANE_BITS * lane) for lane, count in enumerate(counts))


def unpack_lanes(data):
    return [data >> (LANE_BITS * lane) & 0xFFFF for lane in range(LANES)]


# CODE
def check_byte(data, address):
    check = 0
    for bit in range(DATA_BITS):
        if data >> bit & 1:
            check ^= DATA_COLUMNS[bit]
    for bit in range(ADDR_BITS):
        if address >> bit & 1:
            check ^= ADDR_COLUMNS[bit]
    return check


def encode(data, address):
    return check_byte(data & DATA_MASK, address) << DATA_BITS | data & DATA_MASK


def zero_word(address):
    return encode(0, address)


def syndrome_of(word, address):
    return (word >> DATA_BITS) ^ check_byte(word & DATA_MASK, address)


def decode(word, address):
    """(class, syndrome, data) of a row read at its intended address. A UE returns the data as read."""
    syndrome = syndrome_of(word, address)
    data = word & DATA_MASK
    if syndrome == 0:
        return CLEAN, 0, data
    bit = SYNDROME_BIT.get(syndrome)
    if bit is None:
        return UNCORRECTABLE, syndrome, data
    if bit < DATA_BITS:
        data ^= 1 << bit
    return CORRECTED, syndrome, data


def flip_mask(bit_a, bit_b=-1):
    """Stored bits of a flip: an index outside 0 to 71 flips nothing, and equal indices flip one."""
    mask = 0
    for bit in (bit_a, bit_b):
        if 0 <= bit < WORD_BITS:
            mask |= 1 << bit
    return mask


def inject_mask(word):
    """Stored bits that an ECC_INJECT word flips when it fires."""
    bit_a = word & 0x7F
    bit_b = word >> 8 & 0x7F
    double = word >> 15 & 1
    return flip_mask(bit_a, bit_b if double else -1)


def inject_fields(word):
    return {"bit_a": word & 0x7F, "bit_b": word >> 8 & 0x7F, "double": word >> 15 & 1,
            "bank": word >> 16 & 0xF, "row": word >> 20 & 0x3FF, "any_row": word >> 30 & 1, "arm": word >> 31 & 1}


def double_flips():
    return combinations(range(WORD_BITS), 2)
