"""Hsiao (72,64) SECDED code, written from the specification's SECDED section.

Codeword bits 63:0 are the data, bits 71:64 the check bits. Data bit i has
the i-th parity-check column of the list "all weight-3 bytes ascending, then
weight-5 bytes ascending"; check bit j has the unit column 1 << j.
"""

DATA_BITS = 64
CHECK_BITS = 8
CODE_BITS = DATA_BITS + CHECK_BITS
DATA_MASK = (1 << DATA_BITS) - 1
CODE_MASK = (1 << CODE_BITS) - 1


def _odd_weight_columns():
    columns = [value for value in range(256) if bin(value).count("1") == 3]
    columns += [value for value in range(256) if bin(value).count("1") == 5]
    return columns[:DATA_BITS]


# Parity-check column of every codeword bit: data bits first, then check bits.
COLUMNS = _odd_weight_columns() + [1 << j for j in range(CHECK_BITS)]
# Syndrome -> codeword bit position it names.
SYNDROME_TO_BIT = {column: position for position, column in enumerate(COLUMNS)}
assert len(SYNDROME_TO_BIT) == CODE_BITS, "parity-check columns must be distinct"


def check_bits(data):
    """Eight check bits of a 64-bit data word."""
    check = 0
    for position in range(DATA_BITS):
        if (data >> position) & 1:
            check ^= COLUMNS[position]
    return check


def encode(data):
    """72-bit codeword of a 64-bit data word."""
    data &= DATA_MASK
    return (check_bits(data) << DATA_BITS) | data


def syndrome(codeword):
    """Stored check bits XOR the check bits recomputed from the stored data."""
    stored_data = codeword & DATA_MASK
    stored_check = (codeword >> DATA_BITS) & ((1 << CHECK_BITS) - 1)
    return stored_check ^ check_bits(stored_data)


def decode(codeword):
    """Decode a 72-bit word.

    Returns (data, cw_corrected, corrected, uncorrectable, syndrome): the
    corrected data and codeword (unchanged when clean or uncorrectable),
    whether one bit was corrected, whether the error is uncorrectable, and
    the 8-bit syndrome.
    """
    codeword &= CODE_MASK
    synd = syndrome(codeword)
    if synd == 0:
        return codeword & DATA_MASK, codeword, False, False, 0
    position = SYNDROME_TO_BIT.get(synd)
    if position is None:
        return codeword & DATA_MASK, codeword, False, True, synd
    fixed = codeword ^ (1 << position)
    return fixed & DATA_MASK, fixed, True, False, synd


def _self_check():
    """Cheap sanity checks of the code's distance, run on import."""
    assert encode(0) == 0, "the all-zero word must be a codeword"
    for position in range(CODE_BITS):
        # A single error names its own bit.
        assert syndrome(1 << position) == COLUMNS[position]
    # Odd-weight columns: every double error has an even, non-zero syndrome.
    for first in range(CODE_BITS):
        for second in range(first + 1, CODE_BITS):
            synd = COLUMNS[first] ^ COLUMNS[second]
            assert synd != 0 and bin(synd).count("1") % 2 == 0


_self_check()
