"""Unit tests of the sram_edac reference model itself (no simulator)."""
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import sram_edac_model as sem  # noqa: E402


def test_columns_follow_the_rule():
    assert sem.COLUMNS[:5] == [7, 11, 13, 14, 19]
    assert len(set(sem.COLUMNS)) == 32
    assert all(bin(c).count("1") == 3 for c in sem.COLUMNS)
    assert sem.COLUMNS == sorted(sem.COLUMNS)
    assert sem.COLUMNS[-1] < 128


def test_zero_is_a_codeword():
    assert sem.encode(0) == 0
    assert sem.decode(0) == (sem.CLEAN, 0, 0)


def test_single_errors_corrected_double_errors_detected():
    rng = random.Random(5)
    for data in [0, sem.M32, 0x8000_0001] + [rng.getrandbits(32) for _ in range(6)]:
        codeword = sem.encode(data)
        assert sem.decode(codeword)[0] == sem.CLEAN
        for bit in range(39):
            status, fixed, syn = sem.decode(codeword ^ 1 << bit)
            assert status == sem.CORR and fixed == codeword, (hex(data), bit)
            assert syn == (sem.COLUMNS[bit] if bit < 32 else 1 << (bit - 32))
        for first in range(39):
            for second in range(first + 1, 39):
                status, fixed, _ = sem.decode(codeword ^ (1 << first) ^ (1 << second))
                assert status == sem.UNCORR and fixed == codeword ^ (1 << first) ^ (1 << second)


def test_check_bit_equation():
    # check[j] is the XOR of the data bits whose column has bit j set.
    rng = random.Random(6)
    for _ in range(20):
        data = rng.getrandbits(32)
        check = sem.encode(data) >> 32
        for j in range(7):
            parity = 0
            for i in range(32):
                if sem.COLUMNS[i] >> j & 1:
                    parity ^= data >> i & 1
            assert check >> j & 1 == parity


def test_reset_values_and_register_rules():
    model = sem.EdacModel(addr_w=10, banks=3, wbuf_depth=3)
    assert model.reg_request(False, sem.ID) == ("ack", 0x5345_4443)
    assert model.reg_request(False, sem.PARAMS) == ("ack", 10 | 3 << 8 | 3 << 12 | 0x0100 << 16)
    assert model.reg_request(False, sem.TIMING) == ("ack", 0x777FF7)
    assert model.reg_request(False, sem.SCRUB_END) == ("ack", 3 * 1024 - 1)
    assert model.reg_request(False, sem.IRQ_ENABLE) == ("ack", 0x6)
    assert model.reg_request(True, sem.ID, 1)[0] == "err"
    assert model.reg_request(False, sem.CTRL, sel=0x7)[0] == "err"
    assert model.reg_request(False, 0x7C)[0] == "err"
    assert model.reg_request(False, 0x09)[0] == "err"
    assert model.reg_request(True, sem.TIMING, 0x777FF0)[0] == "err"
    assert model.reg_request(True, sem.SCRUB_INTERVAL, 15)[0] == "err"
    assert model.reg_request(True, sem.SCRUB_START, 3 << 10)[0] == "err"
    assert model.reg_request(True, sem.SCRUB_START, 3 << 10 - 1)[0] == "ack"
    assert model.reg_request(False, sem.LOG_CLEAR) == ("ack", 0)


def test_read_policy_and_logs():
    model = sem.EdacModel(addr_w=10, banks=2, wbuf_depth=2)
    assert model.mem_request(True, 5, 0x1234_5678) == ("ack", 0)
    model.mem[5] ^= 1 << 3
    assert model.mem_request(False, 5) == ("ack", 0x1234_5678)
    assert model.mem[5] == sem.encode(0x1234_5678)           # written back
    assert model.corr_cnt == 1 and model.irq_status == sem.IRQ_CORR
    assert model.irq_outputs() == (0, 0)                      # CORR not enabled at reset
    model.mem[5] ^= 3
    assert model.mem_request(False, 5) == ("err", 0)
    assert model.irq_outputs() == (0, 1)
    model.reg_request(True, sem.CTRL, 0x1)                    # UNCORR_ERR off: raw data
    assert model.mem_request(False, 5) == ("ack", 0x1234_5678 ^ 3)
    assert model.mem_request(True, 5, 0xFF, 0x1) == ("err", 0)  # RMW: ERR whatever the policy
    assert model.uncorr_cnt == 3
    assert model.first_err == (5, 1 << 31 | sem.COLUMNS[3])
    assert model.last_err[1] >> 8 & 3 == sem.SRC_RMW
    assert model.mem_request(False, 3 << 10)[0] == "err"      # unmapped bank


def test_protection_and_diagnostics():
    model = sem.EdacModel(addr_w=10, banks=2, wbuf_depth=2)
    for offset, value in ((sem.WP0_START, 8), (sem.WP0_END, 9), (sem.WP_CTRL, 1)):
        model.reg_request(True, offset, value)
    assert model.mem_request(True, 9, 1, 0) == ("err", 0)
    assert model.mem_request(True, 10, 1) == ("ack", 0)
    assert model.wp_log == 1 and model.wp_last == 9 and model.irq_outputs() == (0, 1)
    model.reg_request(True, sem.DIAG_XOR_DATA, 1)
    model.reg_request(True, sem.DIAG_CB_OVR, 0x11)
    model.reg_request(True, sem.DIAG_CTRL, 3)
    model.mem_request(True, 11, 0x10)
    assert model.mem[11] == 0x11 | 0x11 << 32
    assert model.reg_request(False, sem.DIAG_CTRL) == ("ack", 0)


def test_scrub_walk():
    model = sem.EdacModel(addr_w=10, banks=2, wbuf_depth=2)
    for adr in range(1020, 1030):
        model.mem_request(True, adr, adr)
    model.reg_request(True, sem.SCRUB_START, 1022)
    model.reg_request(True, sem.SCRUB_END, 1025)
    model.reg_request(True, sem.CTRL, 0x7)
    seen = [model.scrub_read(model.scrub_next)[0] for _ in range(6)]
    assert seen == [1022, 1023, 1024, 1025, 1022, 1023]
    assert model.scrub_passes == 1


def test_timing_figures():
    fig = sem.timing_figures(sem.MIN_TIMING)
    assert (fig["t_rd"], fig["t_wr"], fig["t_rmw"], fig["w"]) == (2, 2, 5, 14)
    assert (fig["read_design"], fig["partial_design"], fig["b2b_depth1"]) == (4, 6, 4)
    # The specification's minimum-timing example: N = 64, SCRUB_INTERVAL = 32.
    assert 32 >= fig["w"] + fig["t_scrub"] and 63 * 32 + fig["w"] + fig["t_scrub"] == 2035
    reset = sem.timing_figures(sem.RESET_TIMING)
    assert not reset["partial_holds"]
    assert (reset["partial_design"], reset["w"], reset["b2b_depth1"]) == (68, 156, 30)
    assert [sem.response_bound(sem.RESET_TIMING, depth) for depth in (1, 2, 4)] == [296, 444, 740]
