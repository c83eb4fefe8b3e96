"""cocotb tests of iv_secded_enc and iv_secded_dec (bench secded_bench) against
the independent Hsiao model in tests/model/hsiao.py: the encoder on corner and
random words, every single-bit error corrected with its syndrome, every
double-bit pair detected and never miscorrected."""
import itertools
import random

import cocotb
from cocotb.triggers import Timer

from model import hsiao

STEP_NS = 1
# Watchdog: every evaluation takes one step; no test needs more than this.
MAX_STEPS = 60000
SINGLE_WORDS = 300
DOUBLE_WORDS = 16


def corner_words():
    ones = (1 << hsiao.DATA_BITS) - 1
    walking_ones = [1 << position for position in range(hsiao.DATA_BITS)]
    walking_zeros = [ones ^ word for word in walking_ones]
    return [0, ones, 0x5555_5555_5555_5555, 0xAAAA_AAAA_AAAA_AAAA] + walking_ones + walking_zeros


async def encode(dut, data):
    dut.enc_data_i.value = data
    await Timer(STEP_NS, unit="ns")
    return dut.enc_codeword_o.value.to_unsigned()


async def decode(dut, codeword):
    """Drive the decoder; returns (data, codeword, corrected, uncorrectable, syndrome)."""
    dut.dec_codeword_i.value = codeword
    await Timer(STEP_NS, unit="ns")
    return (
        dut.dec_data_o.value.to_unsigned(),
        dut.dec_codeword_o.value.to_unsigned(),
        bool(dut.dec_corrected_o.value),
        bool(dut.dec_uncorrectable_o.value),
        dut.dec_syndrome_o.value.to_unsigned(),
    )


def watchdog():
    return {"timeout_time": MAX_STEPS * STEP_NS, "timeout_unit": "ns"}


@cocotb.test(**watchdog())
async def encoder_matches_model(dut):
    """Encoder output equals the model's codeword; a clean codeword decodes clean."""
    rng = random.Random(101)
    words = corner_words() + [rng.getrandbits(hsiao.DATA_BITS) for _ in range(2000)]
    for data in words:
        expected = hsiao.encode(data)
        got = await encode(dut, data)
        assert got == expected, f"encode({data:#018x}) = {got:#020x}, model {expected:#020x}"
        result = await decode(dut, got)
        assert result == (data, expected, False, False, 0), (
            f"clean codeword {expected:#020x} decoded as {result}")
    dut._log.info("encoder: %d words match the model", len(words))


@cocotb.test(**watchdog())
async def single_errors_corrected(dut):
    """Every single-bit error at all 72 positions: data and codeword corrected,
    corrected flag, no uncorrectable flag, syndrome equal to the bit's column."""
    rng = random.Random(202)
    words = [0, (1 << hsiao.DATA_BITS) - 1] + [rng.getrandbits(hsiao.DATA_BITS)
                                               for _ in range(SINGLE_WORDS)]
    checked = 0
    for data in words:
        clean = hsiao.encode(data)
        for position in range(hsiao.CODE_BITS):
            corrupted = clean ^ (1 << position)
            expected = hsiao.decode(corrupted)
            assert expected[:4] == (data, clean, True, False)
            got = await decode(dut, corrupted)
            assert got == expected, (
                f"data {data:#018x} bit {position}: dut (data, cw, corr, uncorr, synd) = "
                f"{tuple(hex(v) if isinstance(v, int) and not isinstance(v, bool) else v for v in got)}"
                f", model {expected}")
            checked += 1
    dut._log.info("single errors: %d cases corrected", checked)


@cocotb.test(**watchdog())
async def double_errors_detected(dut):
    """All 2556 double-bit pairs on a sample of words: uncorrectable, never
    flagged corrected, no bit flipped, syndrome as the model's."""
    rng = random.Random(303)
    words = [0, (1 << hsiao.DATA_BITS) - 1] + [rng.getrandbits(hsiao.DATA_BITS)
                                               for _ in range(DOUBLE_WORDS - 2)]
    pairs = list(itertools.combinations(range(hsiao.CODE_BITS), 2))
    assert len(pairs) == 2556
    checked = 0
    for data in words:
        clean = hsiao.encode(data)
        for first, second in pairs:
            corrupted = clean ^ (1 << first) ^ (1 << second)
            got_data, got_cw, corrected, uncorrectable, synd = await decode(dut, corrupted)
            assert uncorrectable and not corrected, (
                f"data {data:#018x} bits {first},{second}: corrected={corrected} "
                f"uncorrectable={uncorrectable}")
            assert got_cw == corrupted and got_data == corrupted & hsiao.DATA_MASK, (
                f"data {data:#018x} bits {first},{second}: decoder changed the word "
                f"to {got_cw:#020x} (miscorrection)")
            assert synd == hsiao.syndrome(corrupted), (
                f"bits {first},{second}: syndrome {synd:#04x}, model {hsiao.syndrome(corrupted):#04x}")
            checked += 1
    dut._log.info("double errors: %d cases detected", checked)
