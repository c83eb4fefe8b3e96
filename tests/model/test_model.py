"""Known-answer tests of the reference model: small cases worked by hand, and
dot product and axpy against NumPy."""
import random
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from model import iv_model as ivm  # noqa: E402

NREG = 512
FULL = {"rd": (0, NREG - 1), "wr": (0, NREG - 1)}


def cmd(**fields):
    return ivm.encode(**fields)


def test_encode_decode_round_trip():
    rng = random.Random(1)
    for _ in range(500):
        word = rng.getrandbits(128)
        assert ivm.encode(ivm.decode(word)) == word
    fields = ivm.decode(cmd(opcode=5, ew16=1, sf=1, vd_head=0x1ABC, vs1_head=3, vs2_head=0x1FFF,
                     tag=0xA5, count=0xFFFFFF, scalar=0xDEADBEEF))
    assert (fields.opcode, fields.ew16, fields.sf, fields.vd_head, fields.vs1_head, fields.vs2_head) == (5, 1, 1, 0x1ABC, 3, 0x1FFF)
    assert (fields.tag, fields.count, fields.scalar, fields.rsvd_lo, fields.rsvd_hi) == (0xA5, 0xFFFFFF, 0xDEADBEEF, 0, 0)
    # Field positions by hand: opcode 5:0, ew 6, sf 7, vd 20:8, tag 63:56, count 87:64.
    assert cmd(opcode=1, ew16=1, sf=1, vd_head=1, tag=1, count=1) == (
        1 | 1 << 6 | 1 << 7 | 1 << 8 | 1 << 56 | 1 << 64)
    with pytest.raises(ValueError):
        cmd(vd_head=1 << 13)


def test_ranges_per_operand_table():
    # int8: 8 lanes; 17 elements cover 3 registers.
    assert ivm.ranges(cmd(opcode=1, vd_head=10, vs1_head=20, vs2_head=30, count=17), NREG) == {
        "vd": (10, 12), "vs1": (20, 22), "vs2": (30, 32)}
    # int16 scalar form: no vs2; 4 lanes, 8 elements = 2 registers.
    assert ivm.ranges(cmd(opcode=3, ew16=1, sf=1, vd_head=0, vs1_head=5, vs2_head=9, count=8), NREG) == {
        "vd": (0, 1), "vs1": (5, 6), "vs2": None}
    # AXPY always uses vs2.
    assert ivm.ranges(cmd(opcode=4, vd_head=0, vs1_head=8, vs2_head=16, count=8), NREG)["vs2"] == (16, 16)
    # DOT: vd one register.
    assert ivm.ranges(cmd(opcode=5, ew16=1, vd_head=7, vs1_head=0, vs2_head=128, count=512), NREG) == {
        "vd": (7, 7), "vs1": (0, 127), "vs2": (128, 255)}
    # GATHER: vs1 has s elements, vs2 count 16-bit indices.
    assert ivm.ranges(cmd(opcode=6, vd_head=0, vs1_head=100, vs2_head=200, count=9, scalar=20), NREG) == {
        "vd": (0, 1), "vs1": (100, 102), "vs2": (200, 202)}
    # SCATTER: vd has s elements.
    assert ivm.ranges(cmd(opcode=7, ew16=1, vd_head=0, vs1_head=100, vs2_head=200, count=5, scalar=9), NREG) == {
        "vd": (0, 2), "vs1": (100, 101), "vs2": (200, 201)}
    # Zero count: no ranges.
    assert ivm.ranges(cmd(opcode=1, count=0), NREG) == {"vd": None, "vs1": None, "vs2": None}


def test_check_rule_order_and_edges():
    add = dict(opcode=1, vd_head=0, vs1_head=100, vs2_head=200, count=8)
    assert ivm.check(cmd(**add), 0, FULL, {}, NREG) == ("start", 0)
    assert ivm.check(cmd(**add), 0, FULL, {}, NREG, ecc_err=True) == ("reject", ivm.ERR_CMD_ECC)
    for bad in (dict(opcode=0), dict(opcode=8), dict(opcode=63), dict(rsvd_lo=1), dict(rsvd_hi=0x80),
                dict(opcode=4, sf=1), dict(opcode=6), dict(opcode=7)):
        assert ivm.check(cmd(**{**add, **bad}), 0, FULL, {}, NREG) == ("reject", ivm.ERR_ILLEGAL), bad
    # Gather legal once built.
    gat = cmd(opcode=6, vd_head=0, vs1_head=100, vs2_head=200, count=8, scalar=8)
    assert ivm.check(gat, 0, FULL, {}, NREG, gather_scatter_built=True) == ("start", 0)
    # ILLEGAL before RANGE.
    assert ivm.check(cmd(opcode=9, vd_head=600, count=8), 0, FULL, {}, NREG) == ("reject", 1)
    # RANGE: tail NREG-1 fine, NREG not; head past the pool; huge count.
    assert ivm.check(cmd(**{**add, "vd_head": 511}), 0, FULL, {}, NREG)[0] == "start"
    assert ivm.check(cmd(**{**add, "vd_head": 511, "count": 9}), 0, FULL, {}, NREG) == ("reject", 2)
    assert ivm.check(cmd(**{**add, "vs2_head": 0x1FFF}), 0, FULL, {}, NREG) == ("reject", 2)
    assert ivm.check(cmd(**{**add, "count": 0xFFFFFF}), 0, FULL, {}, NREG) == ("reject", 2)
    # Zero count passes RANGE/WINDOW/OVERLAP.
    assert ivm.check(cmd(**{**add, "vd_head": 0x1FFF, "count": 0}), 0,
                   {"rd": (5, 4), "wr": (5, 4)}, {}, NREG) == ("start", 0)
    # WINDOW, inclusive.
    win = {"rd": (100, 200), "wr": (0, 0)}
    assert ivm.check(cmd(**add), 0, win, {}, NREG) == ("start", 0)
    assert ivm.check(cmd(**{**add, "vd_head": 1}), 0, win, {}, NREG) == ("reject", 3)
    assert ivm.check(cmd(**{**add, "vs1_head": 99}), 0, win, {}, NREG) == ("reject", 3)
    assert ivm.check(cmd(**{**add, "count": 9}), 0, win, {}, NREG) == ("reject", 3)
    # RANGE before WINDOW.
    assert ivm.check(cmd(**{**add, "vd_head": 600}), 0, win, {}, NREG) == ("reject", 2)
    # OVERLAP: same head fine, off by one not.
    assert ivm.check(cmd(**{**add, "vs1_head": 0}), 0, FULL, {}, NREG) == ("start", 0)
    assert ivm.check(cmd(**{**add, "vs1_head": 1, "count": 16}), 0, FULL, {}, NREG) == ("reject", 4)
    assert ivm.check(cmd(**{**add, "vs1_head": 2, "count": 16}), 0, FULL, {}, NREG) == ("start", 0)
    # DOT may overlap.
    assert ivm.check(cmd(opcode=5, vd_head=3, vs1_head=0, vs2_head=8, count=64), 0, FULL, {}, NREG) == ("start", 0)
    # Gather vd may not overlap its index vector.
    gat_ov = cmd(opcode=6, vd_head=0, vs1_head=100, vs2_head=0, count=8, scalar=8)
    assert ivm.check(gat_ov, 0, FULL, {}, NREG, gather_scatter_built=True) == ("reject", 4)


def test_check_hazards():
    cand = cmd(opcode=1, vd_head=0, vs1_head=100, vs2_head=200, count=8)  # vd 0, vs 100, 200
    other_writes_100 = {3: {"vd": (100, 110), "vs1": None, "vs2": None}}
    other_reads_0 = {3: {"vd": (300, 300), "vs1": (0, 0), "vs2": None}}
    other_reads_100 = {3: {"vd": (300, 300), "vs1": (100, 105), "vs2": (200, 210)}}
    assert ivm.check(cand, 0, FULL, other_writes_100, NREG) == ("wait", 0)
    assert ivm.check(cand, 0, FULL, other_reads_0, NREG) == ("wait", 0)
    assert ivm.check(cand, 0, FULL, other_reads_100, NREG) == ("start", 0)  # shared sources
    # Own channel ignored; rejection wins over hazard.
    assert ivm.check(cand, 3, FULL, other_writes_100, NREG) == ("start", 0)
    assert ivm.check(cmd(opcode=1, vd_head=0, vs1_head=100, vs2_head=200, count=8, rsvd_lo=1), 0,
                   FULL, other_writes_100, NREG) == ("reject", 1)


def words(values, bits):
    return ivm.pack_elements(values, bits)


def test_execute_elementwise_by_hand():
    pool = [0] * NREG
    pool[100] = words([1, 2, 3, 4, 5, 6, 7, 0x7F], 8)[0]
    pool[200] = words([1, 1, 1, 1, 1, 1, 1, 1], 8)[0]
    pool[0] = 0xFFFF_FFFF_FFFF_FFFF
    writes, flags = ivm.execute(cmd(opcode=1, vd_head=0, vs1_head=100, vs2_head=200, count=8), pool)
    assert flags == 0
    assert writes == [(0, words([2, 3, 4, 5, 6, 7, 8, 0x80], 8)[0])]
    # Tail merge: 3 elements, lanes 3..7 keep 0xFF.
    writes, _ = ivm.execute(cmd(opcode=2, vd_head=0, vs1_head=100, vs2_head=200, count=3), pool)
    assert writes == [(0, 0xFFFF_FFFF_FF02_0100)]
    # int16 MUL keeps the low half: 0x7FFF * 0x7FFF = 0x3FFF0001 -> 0x0001.
    pool[300] = words([0x7FFF, -32768, 3, -2], 16)[0]
    writes, _ = ivm.execute(cmd(opcode=3, ew16=1, vd_head=1, vs1_head=300, vs2_head=300, count=4), pool)
    assert writes == [(1, words([1, 0, 9, 4], 16)[0])]
    # Scalar form with a signed 8-bit scalar (0xFF = -1): MUL by -1.
    writes, _ = ivm.execute(cmd(opcode=3, sf=1, vd_head=1, vs1_head=100, count=2, scalar=0x1FF), pool)
    assert writes == [(1, words([-1, -2, 0, 0, 0, 0, 0, 0], 8)[0])]
    # AXPY: a = 3, 3x + y.
    writes, _ = ivm.execute(cmd(opcode=4, vd_head=2, vs1_head=100, vs2_head=200, count=8, scalar=3), pool)
    assert writes == [(2, words([4, 7, 10, 13, 16, 19, 22, (3 * 127 + 1) & 0xFF], 8)[0])]


def test_execute_dot_by_hand_and_sign_extension():
    pool = [0] * NREG
    pool[10] = words([-1, 2, -3, 4], 16)[0]
    pool[11] = words([5, 0, 0, 0], 16)[0]
    pool[20] = words([7, 7, 7, 7], 16)[0]
    pool[21] = words([-1, 100, 100, 100], 16)[0]
    writes, _ = ivm.execute(cmd(opcode=5, ew16=1, vd_head=30, vs1_head=10, vs2_head=20, count=5), pool)
    assert writes == [(30, (-7 + 14 - 21 + 28 - 5) & ivm.WORD_MASK)]
    writes, _ = ivm.execute(cmd(opcode=5, ew16=1, sf=1, vd_head=30, vs1_head=10, count=4, scalar=1), pool)
    assert writes == [(30, 2)]
    writes, _ = ivm.execute(cmd(opcode=5, ew16=1, sf=1, vd_head=30, vs1_head=10, count=3, scalar=0xFFFF), pool)
    assert writes == [(30, 2)]  # -(-1 + 2 - 3)
    # Zero count: nothing.
    assert ivm.execute(cmd(opcode=5, vd_head=30, count=0), pool) == ([], 0)


def test_gather_scatter_by_hand():
    pool = [0] * NREG
    pool[100] = words(list(range(10, 18)), 8)[0]
    pool[200] = words([7, 0, 8, 3], 16)[0]          # index 8 == source length: OOR
    pool[0] = 0xAAAA_AAAA_AAAA_AAAA
    writes, flags = ivm.execute(cmd(opcode=6, vd_head=0, vs1_head=100, vs2_head=200, count=4, scalar=8), pool)
    assert flags == ivm.FLAG_GATHER_OOR
    assert writes == [(0, 0xAAAA_AAAA_0D00_0A11)]
    # Scatter with all indices equal: the last element wins.
    pool[201] = words([2, 2, 2, 2], 16)[0]
    writes, flags = ivm.execute(cmd(opcode=7, vd_head=0, vs1_head=100, vs2_head=201, count=4, scalar=8), pool)
    assert flags == 0
    assert writes == [(0, (0xAAAA_AAAA_AAAA_AAAA & ~(0xFF << 16)) | (13 << 16))]
    pool[202] = words([1, 9, 1, 1], 16)[0]
    _, flags = ivm.execute(cmd(opcode=7, vd_head=0, vs1_head=100, vs2_head=202, count=4, scalar=8), pool)
    assert flags == ivm.FLAG_SCATTER_OOR


@pytest.mark.parametrize("ew16", [0, 1])
def test_dot_and_axpy_against_numpy(ew16):
    rng = np.random.default_rng(7 + ew16)
    bits = 16 if ew16 else 8
    dtype = np.int16 if ew16 else np.int8
    count = 512
    lanes = 64 // bits
    regs = count // lanes
    x_vec = rng.integers(-(1 << (bits - 1)), 1 << (bits - 1), count).astype(dtype)
    y_vec = rng.integers(-(1 << (bits - 1)), 1 << (bits - 1), count).astype(dtype)
    x_vec[0], y_vec[0] = -(1 << (bits - 1)), -(1 << (bits - 1))
    pool = [0] * NREG
    pool[0:regs] = words([int(v) for v in x_vec], bits)
    pool[256:256 + regs] = words([int(v) for v in y_vec], bits)
    writes, _ = ivm.execute(cmd(opcode=5, ew16=ew16, vd_head=500, vs1_head=0, vs2_head=256, count=count), pool)
    expected = int(np.dot(x_vec.astype(np.int64), y_vec.astype(np.int64)))
    assert writes == [(500, expected & ivm.WORD_MASK)]
    multiplier = -3
    writes, _ = ivm.execute(cmd(opcode=4, ew16=ew16, vd_head=128, vs1_head=0, vs2_head=256, count=count,
                              scalar=multiplier & 0xFFFFFFFF), pool)
    got = np.array(ivm.unpack_elements([word for _, word in writes], bits, count), dtype=np.int64)
    with np.errstate(over="ignore"):
        ref = (dtype(multiplier) * x_vec + y_vec).astype(dtype)
    np.testing.assert_array_equal(got, ref.astype(np.int64))


def test_dot_worst_case_fits_48_bits():
    # The largest possible sum: every int16 product -32768 x -32768 over 1024 x 4 elements.
    count = 1024 * 4
    pool = [words([-32768] * 4, 16)[0]] * 1024
    writes, _ = ivm.execute(cmd(opcode=5, ew16=1, vd_head=0, vs1_head=0, vs2_head=0, count=count), pool)
    assert writes == [(0, count << 30)]
    assert count << 30 < 1 << 47


def test_poison_abort_written_count():
    pool = [0] * NREG
    poisoned = frozenset({102})
    out = ivm.run_command(cmd(opcode=1, vd_head=0, vs1_head=100, vs2_head=200, count=64), pool, poisoned)
    assert out.aborted and out.written == 2 and [addr for addr, _ in out.writes] == [0, 1]
    out = ivm.run_command(cmd(opcode=5, vd_head=0, vs1_head=100, vs2_head=200, count=64), pool, poisoned)
    assert out.aborted and out.writes == [] and out.written == 0


def test_engine_basic_flow():
    eng = ivm.Engine()
    page = ivm.chan_addr
    assert eng.read(ivm.global_addr(ivm.G_ID)) == ("ack", ivm.ID_VALUE)
    assert eng.read(ivm.global_addr(ivm.G_PARAMS)) == ("ack", 8 | 512 << 8 | 64 << 24 | 16 << 32 | 4 << 40 | 64 << 48)
    assert eng.read(page(0, ivm.IRQ_ENABLE)) == ("ack", 2)
    assert eng.read(page(0, ivm.RD_WINDOW)) == ("ack", 511 << 32)
    assert eng.write(ivm.pool_addr(100), 0x0102030405060708) == ("ack", None)
    assert eng.write(ivm.pool_addr(200), 0x0101010101010101) == ("ack", None)
    command = cmd(opcode=1, vd_head=0, vs1_head=100, vs2_head=200, count=8, tag=0x5A)
    assert eng.write(page(1, ivm.CMD_LO), command & ivm.WORD_MASK) == ("ack", None)
    assert eng.write(page(1, ivm.CMD_HI), command >> 64) == ("ack", None)
    assert eng.read(page(1, ivm.STATUS)) == ("ack", None)  # in flight: timing decides
    with pytest.raises(ivm.ModelUndetermined):
        eng.write(ivm.pool_addr(100), 0)
    eng.started(1)
    assert eng.write(ivm.pool_addr(100), 0) == ("err", None)
    result = eng.retired(1)
    assert result.kind == "done"
    assert eng.pool[0] == 0x0203040506070809
    kind, value, mask = eng.expect_read(page(1, ivm.STATUS))
    assert kind == "ack" and value == 0x5A << 24
    assert eng.read(page(1, ivm.RETIRED)) == ("ack", 1)
    assert eng.read(page(1, ivm.IRQ_STATUS)) == ("ack", ivm.IRQ_DONE)
    # Bus errors.
    assert eng.write(page(0, ivm.STATUS), 0) == ("err", None)
    assert eng.read(page(0, 0x58)) == ("err", None)
    assert ivm.Engine(channels=4).read(page(4, 0)) == ("err", None)
    assert eng.read(page(8, 0)) == ("ack", ivm.ID_VALUE)  # channel page 8 is the global page
    assert eng.read(0x0804) == ("err", None)
    assert eng.read(ivm.pool_addr(512)) == ("err", None)
    assert eng.read(page(0, ivm.CMD_LO), sel=0x0F) == ("err", None)
    assert eng.read(page(0, ivm.CONTROL)) == ("ack", 0)
    # Lock.
    assert eng.write(page(2, ivm.LOCK), 1) == ("ack", None)
    assert eng.write(page(2, ivm.WR_WINDOW), 5) == ("err", None)
    assert eng.read(page(2, ivm.LOCK)) == ("ack", 1)


def test_engine_reject_halt_resume_flush_and_full_fifo():
    eng = ivm.Engine()
    page = ivm.chan_addr
    bad = cmd(opcode=1, vd_head=600, count=8, tag=7)
    good = cmd(opcode=1, vd_head=0, vs1_head=100, vs2_head=200, count=8, tag=8)
    eng.write(page(0, ivm.CMD_LO), bad & ivm.WORD_MASK)
    assert eng.write(page(0, ivm.CMD_HI), bad >> 64) == ("ack", None)
    result = eng.retired(0)
    assert (result.kind, result.err, result.tag) == ("error", ivm.ERR_RANGE, 7)
    # Halted: the queue fills to FIFO_DEPTH and the next push is refused.
    for _ in range(4):
        eng.write(page(0, ivm.CMD_LO), good & ivm.WORD_MASK)
        assert eng.write(page(0, ivm.CMD_HI), good >> 64) == ("ack", None)
    assert eng.write(page(0, ivm.CMD_HI), 0x1234) == ("err", None)
    assert eng.read(page(0, ivm.CMD_HI)) == ("ack", good >> 64)
    kind, value, mask = eng.expect_read(page(0, ivm.STATUS))
    assert value == ivm.CH_HALTED | ivm.ERR_RANGE << 4 | 4 << 12 | 1 << 16 | 7 << 24
    assert eng.read(page(0, ivm.ERR_DETAIL)) == ("ack", ivm.ERR_RANGE | 7 << 8)
    assert eng.read(page(0, ivm.IRQ_STATUS)) == ("ack", ivm.IRQ_ERROR)
    assert eng.write(page(0, ivm.IRQ_STATUS), ivm.IRQ_ERROR) == ("ack", None)
    assert eng.read(page(0, ivm.IRQ_STATUS)) == ("ack", 0)
    eng.write(page(0, ivm.CONTROL), ivm.CONTROL_RESUME)
    assert eng.retired(0).kind == "done"
    eng.write(page(0, ivm.CMD_LO), bad & ivm.WORD_MASK)
    eng.write(page(0, ivm.CMD_HI), bad >> 64)
    for _ in range(3):
        eng.retired(0)
    assert eng.retired(0).kind == "error"
    eng.write(page(0, ivm.CONTROL), ivm.CONTROL_FLUSH)
    kind, value, mask = eng.expect_read(page(0, ivm.STATUS))
    assert value == ivm.ERR_RANGE << 4 | 7 << 24
