import os
import re

import numpy as np
import pytest

from lrp_model import ecc

REPO = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
MATRIX = os.path.join(REPO, "rtl", "lrp_ecc_matrix.svh")


def random_words(count, seed):
    rng = np.random.default_rng(seed)
    data = [int(v) for v in rng.integers(0, 1 << 63, size=count, dtype=np.int64)]
    data = [v | int(rng.integers(0, 2)) << 63 for v in data]
    addresses = [int(v) for v in rng.integers(0, 1 << ecc.ADDR_BITS, size=count)]
    return list(zip(data, addresses)) + [(0, 0), (ecc.DATA_MASK, (1 << ecc.ADDR_BITS) - 1)]


# COLUMNS
def test_columns_follow_the_rule():
    assert ecc.DATA_COLUMNS[:5] == [0x07, 0x0B, 0x0D, 0x0E, 0x13]
    assert ecc.DATA_COLUMNS[55] == 0xE0
    assert ecc.DATA_COLUMNS[56:60] == [0x1F, 0x2F, 0x37, 0x3B]
    assert len(ecc.DATA_COLUMNS) == 64 and len(ecc.ADDR_COLUMNS) == 11
    assert all(bin(c).count("1") == 3 for c in ecc.DATA_COLUMNS[:56])
    assert all(bin(c).count("1") == 5 for c in ecc.DATA_COLUMNS[56:] + ecc.ADDR_COLUMNS)
    everything = ecc.DATA_COLUMNS + ecc.ADDR_COLUMNS + ecc.CHECK_COLUMNS
    assert len(set(everything)) == len(everything)


def header_columns(name):
    with open(MATRIX) as handle:
        text = handle.read()
    match = re.search(r"\]\s*" + name + r"\s*=\s*\{([^}]*)\}", text)
    assert match, f"{name} not found in the generated header"
    values = [int(v, 16) for v in re.findall(r"8'h([0-9a-fA-F]{2})", match.group(1))]
    # the first element of a packed concatenation is the highest index
    return values[::-1]


def test_columns_match_the_generated_header():
    assert header_columns("EccDataColumns") == ecc.DATA_COLUMNS
    assert header_columns("EccAddrColumns") == ecc.ADDR_COLUMNS


# CODE
def test_clean_words_decode_clean():
    for data, address in random_words(200, 1):
        assert ecc.decode(ecc.encode(data, address), address) == (ecc.CLEAN, 0, data)


def test_every_single_flip_is_corrected():
    for data, address in random_words(40, 2):
        word = ecc.encode(data, address)
        for bit in range(ecc.WORD_BITS):
            kind, syndrome, out = ecc.decode(word ^ 1 << bit, address)
            assert kind == ecc.CORRECTED and out == data, (hex(data), address, bit)
            assert syndrome == ecc.STORED_COLUMNS[bit]


def test_every_double_flip_is_uncorrectable():
    for data, address in random_words(6, 3):
        word = ecc.encode(data, address)
        for first, second in ecc.double_flips():
            kind, _, out = ecc.decode(word ^ (1 << first) ^ (1 << second), address)
            assert kind == ecc.UNCORRECTABLE, (hex(data), address, first, second)
            # the data of a UE is used as read
            assert out == (word ^ (1 << first) ^ (1 << second)) & ecc.DATA_MASK


def test_address_faults_of_one_and_two_bits_are_uncorrectable():
    for data, address in random_words(30, 4):
        word = ecc.encode(data, address)
        for flips in [[k] for k in range(ecc.ADDR_BITS)] + [[j, k] for j in range(ecc.ADDR_BITS)
                                                           for k in range(j + 1, ecc.ADDR_BITS)]:
            wrong = address
            for k in flips:
                wrong ^= 1 << k
            # the word of row `address` read while the decoder expects row `wrong`
            kind, _, out = ecc.decode(word, wrong)
            assert kind == ecc.UNCORRECTABLE and out == data, (address, flips)


def test_zero_code_words():
    words = {ecc.zero_word(ecc.ecc_address(buffer, row)) for buffer in (0, 1) for row in range(ecc.BANK_ROWS)}
    assert all(word & ecc.DATA_MASK == 0 for word in words)
    assert ecc.zero_word(ecc.ecc_address(0, 1)) != ecc.zero_word(ecc.ecc_address(1, 1))
    assert ecc.zero_word(ecc.ecc_address(0, 1)) != ecc.zero_word(ecc.ecc_address(0, 2))
    # the rule makes the zero code word all zeros for 32 rows, row 0 of buffer 0 among them
    zeros = [(buffer, row) for buffer in (0, 1) for row in range(ecc.BANK_ROWS)
             if ecc.zero_word(ecc.ecc_address(buffer, row)) == 0]
    assert len(zeros) == 32 and zeros[0] == (0, 0)
    for buffer, row in zeros:
        check = 0
        for k in range(ecc.ADDR_BITS):
            if ecc.ecc_address(buffer, row) >> k & 1:
                check ^= ecc.ADDR_COLUMNS[k]
        assert check == 0


def test_flip_and_inject_masks():
    assert ecc.flip_mask(3) == 8
    assert ecc.flip_mask(3, 3) == 8
    assert ecc.flip_mask(71, 0) == 1 << 71 | 1
    assert ecc.flip_mask(72) == 0 and ecc.flip_mask(127, 5) == 32
    word = 5 | 5 << 8 | 1 << 15 | 3 << 16 | 17 << 20 | 1 << 31
    assert ecc.inject_mask(word) == 32
    assert ecc.inject_mask(5 | 6 << 8) == 32
    assert ecc.inject_mask(5 | 6 << 8 | 1 << 15) == 96
    assert ecc.inject_mask(100 | 64 << 8 | 1 << 15) == 1 << 64
    fields = ecc.inject_fields(word | 1 << 30)
    assert (fields["bank"], fields["row"], fields["any_row"], fields["arm"]) == (3, 17, 1, 1)


# ROWS
@pytest.mark.parametrize("channel", [0, 5, 17, 63])
def test_rows_hold_four_bins_of_one_bank(channel):
    seen = set()
    for bin_index in range(1024):
        bank, row, lane = ecc.locate(channel, bin_index)
        assert row >> 4 == channel
        found_channel, bins = ecc.row_bins(bank, row)
        assert found_channel == channel and bins[lane] == bin_index
        assert all(ecc.bank_of(channel, b) == bank for b in bins)
        assert bins == [bins[0] + 16 * k for k in range(4)]
        seen.add((bank, row, lane))
    assert len(seen) == 1024
