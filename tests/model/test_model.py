"""Known-answer tests of the reference model: small cases worked by hand, dot
product, axpy and gather against NumPy, scatter against an element-order loop."""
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
                dict(opcode=4, sf=1), dict(opcode=6, sf=1), dict(opcode=7, sf=1)):
        assert ivm.check(cmd(**{**add, **bad}), 0, FULL, {}, NREG) == ("reject", ivm.ERR_ILLEGAL), bad
    # Gather legal in vector form.
    gat = cmd(opcode=6, vd_head=0, vs1_head=100, vs2_head=200, count=8, scalar=8)
    assert ivm.check(gat, 0, FULL, {}, NREG) == ("start", 0)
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
    assert ivm.check(gat_ov, 0, FULL, {}, NREG) == ("reject", 4)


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


# ---------------------------------------------------------------------------
# Gather and scatter, from the specification's gather/scatter unit section
# ---------------------------------------------------------------------------
VD, VS1, VS2 = 0, 100, 300


def gs_cmd(opcode, ew16, count, scalar, vd=VD, vs1=VS1, vs2=VS2):
    return cmd(opcode=opcode, ew16=ew16, vd_head=vd, vs1_head=vs1, vs2_head=vs2, count=count,
               scalar=scalar)


def random_pool(seed, nreg=NREG):
    rng = random.Random(seed)
    return [rng.getrandbits(64) for _ in range(nreg)]


def apply(pool, writes):
    after = list(pool)
    for addr, word in writes:
        after[addr] = word
    return after


def elements_of(pool, head, count, bits):
    per_reg = 64 // bits
    regs = -(-count // per_reg)
    return np.array(ivm.unpack_elements(pool[head:head + regs], bits, count, signed=False),
                    dtype=np.int64)


@pytest.mark.parametrize("ew16", [0, 1])
@pytest.mark.parametrize("seed", range(12))
def test_gather_against_numpy(ew16, seed):
    bits = 16 if ew16 else 8
    lanes = 64 // bits
    rng = random.Random(100 + seed + 50 * ew16)
    count = rng.randint(1, 150)
    limit = rng.choice([0, 1, rng.randint(1, 64 * lanes)])
    pool = random_pool(seed)
    indices = ivm.gs_indices_random(count, limit + limit // 4 + 2, seed)
    if seed % 3 == 0:
        indices[rng.randrange(count)] = limit & 0xFFFF        # equal to the source length
        indices[rng.randrange(count)] = 0x8000 + rng.randrange(0x8000)  # unsigned, never negative
    ivm.gs_load(pool, VS2, indices, 16)
    command = gs_cmd(ivm.OP_GATHER, ew16, count, limit)
    outcome = ivm.run_command(command, pool)
    after = apply(pool, outcome.writes)
    idx = np.array(indices, dtype=np.int64)
    source = elements_of(pool, VS1, max(limit, 1), bits)
    in_range = idx < limit
    expected = np.where(in_range, source[np.where(in_range, idx, 0)], 0)
    np.testing.assert_array_equal(elements_of(after, VD, count, bits), expected)
    regs = -(-count // lanes)
    assert [addr for addr, _ in outcome.writes] == list(range(VD, VD + regs))
    # Lanes past the count in a partial last register keep their old value.
    old_lanes = ivm.unpack_elements([pool[VD + regs - 1]], bits, signed=False)
    new_lanes = ivm.unpack_elements([after[VD + regs - 1]], bits, signed=False)
    tail = count - (regs - 1) * lanes
    assert new_lanes[tail:] == old_lanes[tail:]
    assert outcome.flags == (ivm.FLAG_GATHER_OOR if not in_range.all() else 0)
    assert (outcome.aborted, outcome.written) == (False, regs)


@pytest.mark.parametrize("ew16", [0, 1])
@pytest.mark.parametrize("seed", range(12))
def test_scatter_against_element_order_loop(ew16, seed):
    bits = 16 if ew16 else 8
    lanes = 64 // bits
    rng = random.Random(200 + seed + 50 * ew16)
    count = rng.randint(1, 150)
    limit = rng.choice([0, 1, rng.randint(1, 64 * lanes)])
    pool = random_pool(1000 + seed)
    # Few distinct targets make duplicates, and so last-wins, common.
    indices = ivm.gs_indices_random(count, max(2, limit // (1 + seed % 4)) + 2, seed)
    if seed % 3 == 1:
        indices[0] = 0xFFFF
    ivm.gs_load(pool, VS2, indices, 16)
    command = gs_cmd(ivm.OP_SCATTER, ew16, count, limit)
    outcome = ivm.run_command(command, pool)
    after = apply(pool, outcome.writes)
    dest_regs = -(-limit // lanes)
    dest = elements_of(pool, VD, dest_regs * lanes, bits) if dest_regs else np.zeros(0, np.int64)
    source = elements_of(pool, VS1, count, bits)
    skipped = False
    for element in range(count):  # element order: the last one wins
        if indices[element] < limit:
            dest[indices[element]] = source[element]
        else:
            skipped = True
    if dest_regs:
        np.testing.assert_array_equal(elements_of(after, VD, dest_regs * lanes, bits), dest)
    # Nothing outside the destination group changes.
    assert after[:VD] == pool[:VD] and after[VD + dest_regs:] == pool[VD + dest_regs:]
    assert outcome.flags == (ivm.FLAG_SCATTER_OOR if skipped else 0)
    any_hit = any(index < limit for index in indices)
    assert (outcome.aborted, outcome.written) == (False, count if any_hit else 0)


def test_gather_scatter_limit_zero_and_count_zero():
    pool = random_pool(5)
    ivm.gs_load(pool, VS2, [0, 1, 2, 3, 4], 16)
    out = ivm.run_command(gs_cmd(ivm.OP_GATHER, 1, 5, 0), pool)
    assert out.flags == ivm.FLAG_GATHER_OOR and out.written == 2
    assert out.writes == [(VD, 0), (VD + 1, pool[VD + 1] & ~0xFFFF)]
    out = ivm.run_command(gs_cmd(ivm.OP_SCATTER, 1, 5, 0), pool)
    assert (out.writes, out.flags, out.written) == ([], ivm.FLAG_SCATTER_OOR, 0)
    trace = ivm.gs_trace(gs_cmd(ivm.OP_SCATTER, 1, 5, 0), pool)
    assert [(e.write, e.last, e.wr_inc, e.flags) for e in trace.entries] == [
        (False, True, 5, ivm.FLAG_SCATTER_OOR)]
    assert trace.slots == ivm.GsSlots(index_reads=2, source_reads=2, dest_reads=0, writes=0)
    for opcode in (ivm.OP_GATHER, ivm.OP_SCATTER):
        zero = gs_cmd(opcode, 0, 0, 8)
        assert ivm.run_command(zero, pool) == ivm.Outcome([], 0, False, 0)
        assert ivm.gs_slot_count(zero, pool).total == 0
        # S = 0: ceil(24 / 63) = 1 scrub slot on top of the 24 idle cycles.
        assert ivm.gs_cycle_bound(zero, pool) == 25


def test_scatter_entries_wr_inc_and_flags_by_hand():
    pool = [0] * NREG
    # int16: elements 0, 1 on word 0 (element 1 skipped), elements 2, 3 on word 1.
    ivm.gs_load(pool, VS2, [0, 99, 5, 99], 16)
    ivm.gs_load(pool, VS1, [11, 22, 33, 44], 16)
    trace = ivm.gs_trace(gs_cmd(ivm.OP_SCATTER, 1, 4, 8), pool)
    assert [(e.addr, e.write, e.wr_inc, e.flags, e.last, e.first, e.end) for e in trace.entries] == [
        (0, True, 2, ivm.FLAG_SCATTER_OOR, False, 0, 2),
        (1, True, 2, ivm.FLAG_SCATTER_OOR, True, 2, 4)]
    assert [e.word for e in trace.entries] == [11, 33 << 16]
    assert trace.written == 4
    # Leading and trailing skipped elements belong to the one run.
    ivm.gs_load(pool, VS2, [99, 99, 1, 99], 16)
    trace = ivm.gs_trace(gs_cmd(ivm.OP_SCATTER, 1, 4, 8), pool)
    assert [(e.addr, e.wr_inc, e.last) for e in trace.entries] == [(0, 4, True)]
    assert trace.entries[0].word == 33 << 16 and trace.flags == ivm.FLAG_SCATTER_OOR
    # Gather entries: one a destination register, flags per register.
    ivm.gs_load(pool, VS2, [0, 1, 2, 3, 9, 1], 16)
    trace = ivm.gs_trace(gs_cmd(ivm.OP_GATHER, 1, 6, 8), pool)
    assert [(e.addr, e.wr_inc, e.flags, e.last) for e in trace.entries] == [
        (0, 1, 0, False), (1, 1, ivm.FLAG_GATHER_OOR, True)]


def test_scatter_all_indices_equal_last_wins():
    pool = random_pool(9)
    values = [7, -3, 100, -128, 55, 1, 2, 3, 4, 5, 6]
    ivm.gs_load(pool, VS1, [v & 0xFF for v in values], 8)
    ivm.gs_load(pool, VS2, ivm.gs_indices_all_equal(len(values), 13), 16)
    out = ivm.run_command(gs_cmd(ivm.OP_SCATTER, 0, len(values), 16), pool)
    expected = ivm.set_lane(pool[VD + 1], 5, 8, 6)
    assert out.writes == [(VD + 1, expected)] and out.flags == 0 and out.written == len(values)
    slots = ivm.gs_slot_count(gs_cmd(ivm.OP_SCATTER, 0, len(values), 16), pool)
    assert slots == ivm.GsSlots(index_reads=3, source_reads=2, dest_reads=1, writes=1)


def test_slot_counts_by_hand():
    pool = [0] * NREG
    # Identity int16 gather: 1 index, 1 source, 1 write a register.
    ivm.gs_load(pool, VS2, ivm.gs_indices_identity(64), 16)
    slots = ivm.gs_slot_count(gs_cmd(ivm.OP_GATHER, 1, 64, 64), pool)
    assert slots == ivm.GsSlots(16, 16, 0, 16) and slots.total == 48
    # S + ceil((S + 24) / (SCRUB_INTERVAL - 1)) + 24
    assert ivm.gs_cycle_bound(gs_cmd(ivm.OP_GATHER, 1, 64, 64), pool) == 48 + 2 + 24
    assert ivm.gs_cycle_bound(gs_cmd(ivm.OP_GATHER, 1, 64, 64), pool, scrub_interval=16) == 48 + 5 + 24
    # Identity int8: two index words a register, one source word.
    assert ivm.gs_slot_count(gs_cmd(ivm.OP_GATHER, 0, 64, 64), pool) == ivm.GsSlots(16, 8, 0, 8)
    # Partial last register: one tail read; identity int16, 10 elements.
    assert ivm.gs_slot_count(gs_cmd(ivm.OP_GATHER, 1, 10, 64), pool) == ivm.GsSlots(3, 3, 1, 3)
    # All equal: one source read for the whole walk, across registers.
    ivm.gs_load(pool, VS2, ivm.gs_indices_all_equal(10, 3), 16)
    assert ivm.gs_slot_count(gs_cmd(ivm.OP_GATHER, 1, 10, 8), pool) == ivm.GsSlots(3, 1, 1, 3)
    # Out-of-range elements neither read nor break the sequence: 3, OOR, 2, OOR, 1.
    ivm.gs_load(pool, VS2, [3, 50, 2, 50, 1, 7], 16)
    assert ivm.gs_slot_count(gs_cmd(ivm.OP_GATHER, 1, 6, 8), pool) == ivm.GsSlots(2, 2, 1, 2)
    # Two alternating words: a read for every change.
    ivm.gs_load(pool, VS2, ivm.gs_indices_two_words(8, 4), 16)
    assert ivm.gs_slot_count(gs_cmd(ivm.OP_GATHER, 1, 8, 8), pool) == ivm.GsSlots(2, 8, 0, 2)
    # Scatter, two alternating words: a run per element, two merge reads, the
    # other six bases forwarded.
    trace = ivm.gs_trace(gs_cmd(ivm.OP_SCATTER, 1, 8, 8), pool)
    assert trace.slots == ivm.GsSlots(2, 2, 2, 8) and trace.forwarded == 6
    assert trace.dest_addrs == [VD, VD + 1]
    # Scatter identity: every run fills its word, no merge read.
    ivm.gs_load(pool, VS2, ivm.gs_indices_identity(64), 16)
    assert ivm.gs_slot_count(gs_cmd(ivm.OP_SCATTER, 1, 64, 64), pool) == ivm.GsSlots(16, 16, 0, 16)
    assert ivm.gs_slot_count(gs_cmd(ivm.OP_SCATTER, 1, 62, 64), pool) == ivm.GsSlots(16, 16, 1, 16)
    # A word revisited seven runs later is forwarded, eight runs later read again.
    ivm.gs_load(pool, VS2, ivm.gs_indices_on_words([0, 1, 2, 3, 4, 5, 6, 0], 4), 16)
    trace = ivm.gs_trace(gs_cmd(ivm.OP_SCATTER, 1, 8, 64), pool)
    assert trace.dest_addrs == [0, 1, 2, 3, 4, 5, 6] and trace.forwarded == 1
    ivm.gs_load(pool, VS2, ivm.gs_indices_on_words([0, 1, 2, 3, 4, 5, 6, 7, 0], 4), 16)
    trace = ivm.gs_trace(gs_cmd(ivm.OP_SCATTER, 1, 9, 64), pool)
    assert trace.dest_addrs == [0, 1, 2, 3, 4, 5, 6, 7, 0] and trace.forwarded == 0
    assert trace.slots == ivm.GsSlots(3, 3, 9, 9) and trace.slots.total == 24


def test_slice_budget():
    assert ivm.GS_WORST_SLOTS == {(6, 1): 7, (6, 0): 12, (7, 1): 10, (7, 0): 19}
    assert ivm.gs_slice_budget(gs_cmd(ivm.OP_GATHER, 1, 8, 8)) == 48
    assert ivm.gs_slice_budget(gs_cmd(ivm.OP_SCATTER, 0, 8, 8), slice_steps=5) == 19
    assert ivm.gs_slice_budget(gs_cmd(ivm.OP_SCATTER, 1, 8, 8), slice_steps=1) == 10
    assert ivm.gs_slice_budget(gs_cmd(ivm.OP_GATHER, 0, 8, 8), slice_steps=5) == 15


def test_gather_aborts_by_hand():
    pool = random_pool(21)
    ivm.gs_load(pool, VS2, ivm.gs_indices_identity(10), 16)   # int16: registers of 4, 4, 2
    command = gs_cmd(ivm.OP_GATHER, 1, 10, 16)
    clean = ivm.run_command(command, pool)
    assert len(clean.writes) == 3 and not clean.aborted

    def cut(poisoned, command=command):
        out = ivm.run_command(command, pool, frozenset(poisoned))
        assert out.aborted
        entries = ivm.gs_trace(command, pool, poisoned).entries
        assert (entries[-1].write, entries[-1].last, entries[-1].aborted) == (False, True, True)
        return out

    out = cut({VS2 + 1})                 # index word of elements 4..7: register 1
    assert out.written == 1 and out.writes == clean.writes[:1]
    assert cut({VS1 + 2}).written == 2   # source word of elements 8, 9: register 2
    assert cut({VD + 2}).written == 2    # poisoned tail read: the last register
    assert cut({VS2 + 1, VD + 2}).written == 1
    # A poisoned word nobody uses aborts nothing.
    assert not ivm.run_command(command, pool, frozenset({VS1 + 3, VD})).aborted
    # The first element that uses a source word decides, even when shared later.
    ivm.gs_load(pool, VS2, [5, 0, 0, 0, 5, 6, 7, 4], 16)
    assert cut({VS1 + 1}, gs_cmd(ivm.OP_GATHER, 1, 8, 16)).written == 0
    # int8: the second index word of register 0 poisons register 0.
    assert cut({VS2 + 1}, gs_cmd(ivm.OP_GATHER, 0, 16, 16)).written == 0
    # Flags only from completed registers.
    ivm.gs_load(pool, VS2, [0, 99, 1, 2, 3, 4, 5, 6, 8, 9], 16)
    assert cut({VS1 + 2}).flags == ivm.FLAG_GATHER_OOR
    ivm.gs_load(pool, VS2, [0, 1, 2, 3, 99, 5, 6, 7, 8, 9], 16)
    assert cut({VS1 + 2}).flags == ivm.FLAG_GATHER_OOR
    assert cut({VS2 + 1}).flags == 0


def test_scatter_aborts_by_hand():
    pool = random_pool(22)
    # int16: run 0 elements 0..3 fill word 0; run 1 elements 4..7 on word 1
    # (element 6 skipped); run 2 elements 8..11 fill word 2.
    ivm.gs_load(pool, VS2, [0, 1, 2, 3, 4, 5, 99, 4, 8, 9, 10, 11], 16)
    command = gs_cmd(ivm.OP_SCATTER, 1, 12, 32)
    clean = ivm.run_command(command, pool)
    assert [addr for addr, _ in clean.writes] == [0, 1, 2] and clean.written == 12

    def cut(poisoned):
        out = ivm.run_command(command, pool, frozenset(poisoned))
        assert out.aborted and out.writes == clean.writes[:len(out.writes)]
        return out

    # Index word of elements 8..11: the walk reaches element 8 with run 1 open.
    out = cut({VS2 + 2})
    assert (out.written, len(out.writes), out.flags) == (4, 1, 0)
    # Source word of elements 4..7: element 4 starts run 1, which the poison
    # cuts; run 0, which element 4 ends, is written.
    out = cut({VS1 + 1})
    assert (out.written, len(out.writes)) == (4, 1)
    # Source word of elements 8..11 with element 8 on the open run's word: that
    # run is cut.
    ivm.gs_load(pool, VS2, [0, 1, 2, 3, 4, 5, 99, 4, 4, 9, 10, 11], 16)
    out = cut({VS1 + 2})
    assert (out.written, len(out.writes)) == (4, 1)
    ivm.gs_load(pool, VS2, [0, 1, 2, 3, 4, 5, 99, 4, 8, 9, 10, 11], 16)
    # Merge read of run 1 poisoned.
    out = cut({VD + 1})
    assert (out.written, len(out.writes)) == (4, 1)
    # Words filled on every lane are written without a read: no abort.
    for word in (VD, VD + 2):
        out = ivm.run_command(command, pool, frozenset({word}))
        assert not out.aborted and out.writes == clean.writes
    # Index word of elements 0..3: nothing written.
    assert cut({VS2}).written == 0
    # A word written by the command is clean when it is read again later.
    words_hit = [0, 0, 0, 0, 1, 2, 3, 4, 5, 6, 7, 8, 0]
    indices = ivm.gs_indices_on_words(words_hit, 4)
    ivm.gs_load(pool, VS2, indices, 16)
    revisit = gs_cmd(ivm.OP_SCATTER, 1, len(indices), 40)
    trace = ivm.gs_trace(revisit, pool, {VD})
    assert not trace.aborted and trace.dest_addrs[-1] == VD
    # Flags only from completed runs.
    ivm.gs_load(pool, VS2, [0, 99, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11], 16)
    out = ivm.run_command(command, pool, frozenset({VS2 + 2}))
    assert (out.aborted, out.written, out.flags) == (True, 4, ivm.FLAG_SCATTER_OOR)


@pytest.mark.parametrize("opcode", [ivm.OP_GATHER, ivm.OP_SCATTER])
def test_random_poison_cuts_a_prefix(opcode):
    rng = random.Random(31 + opcode)
    for trial in range(200):
        ew16 = trial % 2
        lanes = 4 if ew16 else 8
        count = rng.randint(1, 60)
        limit = rng.randint(1, 12 * lanes)
        pool = random_pool(trial)
        ivm.gs_load(pool, VS2, ivm.gs_indices_random(count, limit + 3, trial), 16)
        command = gs_cmd(opcode, ew16, count, limit)
        clean = ivm.gs_trace(command, pool)
        group = ivm.ranges(command, NREG)
        candidates = [reg for r in group.values() if r for reg in range(r[0], r[1] + 1)]
        poisoned = set(rng.sample(candidates, min(len(candidates), rng.randint(1, 3))))
        trace = ivm.gs_trace(command, pool, poisoned)
        written = [e for e in trace.entries if e.write]
        assert written == [e for e in clean.entries if e.write][:len(written)]
        if trace.aborted:
            assert trace.entries[-1].aborted and trace.slots is None
            assert trace.written == sum(e.wr_inc for e in written)
        else:
            assert trace.entries == clean.entries


def test_fifo_corr_register():
    eng = ivm.Engine()
    page = ivm.chan_addr
    assert ivm.G_FIFO_CORR == 0x68 and ivm.G_INIT_STATUS == 0x60
    assert ivm.G_FIFO_CORR in ivm.GLOBAL_READ_ONLY and ivm.G_FIFO_CORR in ivm.GLOBAL_FAULT_REGS
    assert eng.read(ivm.global_addr(ivm.G_FIFO_CORR)) == ("ack", 0)
    assert eng.write(ivm.global_addr(ivm.G_FIFO_CORR), 1) == ("err", None)
    bad = cmd(opcode=1, vd_head=600, count=8)
    good = cmd(opcode=1, vd_head=0, vs1_head=100, vs2_head=200, count=8)
    for word in (bad, good, good, good):
        eng.write(page(0, ivm.CMD_LO), word & ivm.WORD_MASK)
        eng.write(page(0, ivm.CMD_HI), word >> 64)
    assert eng.retired(0).kind == "error"            # halted, three good commands queued
    eng.fifo_correctable(0, 1)
    eng.fifo_correctable(0, 1)                       # one entry counts once
    assert eng.read(ivm.global_addr(ivm.G_FIFO_CORR)) == ("ack", 0)  # not at the head yet
    eng.fifo_correctable(0, 0)
    assert eng.read(ivm.global_addr(ivm.G_FIFO_CORR)) == ("ack", 1)
    eng.write(page(0, ivm.CONTROL), ivm.CONTROL_RESUME)
    assert eng.read(ivm.global_addr(ivm.G_FIFO_CORR)) == ("ack", None)  # reaching the head is timing
    eng.retired(0)
    eng.retired(0)
    assert eng.read(ivm.global_addr(ivm.G_FIFO_CORR)) == ("ack", None)
    eng.retired(0)
    assert eng.read(ivm.global_addr(ivm.G_FIFO_CORR)) == ("ack", 2)
    # A flushed entry never reached the head.
    for word in (bad, good, good):
        eng.write(page(1, ivm.CMD_LO), word & ivm.WORD_MASK)
        eng.write(page(1, ivm.CMD_HI), word >> 64)
    eng.retired(1)
    eng.fifo_correctable(1, 1)
    eng.write(page(1, ivm.CONTROL), ivm.CONTROL_FLUSH)
    assert eng.read(ivm.global_addr(ivm.G_FIFO_CORR)) == ("ack", 2)
    # Pool upsets leave it determined; it saturates.
    eng.note_upset()
    assert eng.read(ivm.global_addr(ivm.G_FIFO_CORR)) == ("ack", 2)
    eng.fifo_corr = ivm.COUNTER_MAX - 1
    for _ in range(3):
        eng._count_fifo_corr()
    assert eng.read(ivm.global_addr(ivm.G_FIFO_CORR)) == ("ack", ivm.COUNTER_MAX)
    eng.reset()
    assert eng.read(ivm.global_addr(ivm.G_FIFO_CORR)) == ("ack", 0)


def push(eng, chan, word):
    eng.write(ivm.chan_addr(chan, ivm.CMD_LO), word & ivm.WORD_MASK)
    return eng.write(ivm.chan_addr(chan, ivm.CMD_HI), word >> 64)


def test_engine_gather_scatter_flags_irq_and_abort():
    page = ivm.chan_addr
    eng = ivm.Engine()
    source = list(range(1, 9))
    for reg, word in enumerate(words(source, 16)):
        eng.write(ivm.pool_addr(VS1 + reg), word)
    eng.write(ivm.pool_addr(VS2), ivm.gs_index_words([7, 8, 0, 3])[0])
    gather = gs_cmd(ivm.OP_GATHER, 1, 4, 8)
    assert push(eng, 0, gather) == ("ack", None)
    result = eng.retired(0)
    assert result.kind == "done" and eng.pool[VD] == words([8, 0, 1, 4], 16)[0]
    kind, value, _ = eng.expect_read(page(0, ivm.STATUS))
    assert value >> 8 & 3 == ivm.FLAG_GATHER_OOR
    assert eng.read(page(0, ivm.IRQ_STATUS)) == ("ack", ivm.IRQ_DONE | ivm.IRQ_FLAG)
    eng.write(page(0, ivm.IRQ_STATUS), 0x7)
    # The flag is still set: a second out-of-range gather raises no FLAG.
    push(eng, 0, gather)
    eng.retired(0)
    assert eng.read(page(0, ivm.IRQ_STATUS)) == ("ack", ivm.IRQ_DONE)
    eng.write(page(0, ivm.CONTROL), ivm.CONTROL_CLEAR_FLAGS)
    push(eng, 0, gather)
    eng.retired(0)
    assert eng.read(page(0, ivm.IRQ_STATUS)) == ("ack", ivm.IRQ_DONE | ivm.IRQ_FLAG)
    # Scatter aborted by a poisoned source word: element 8 (index 0) starts a
    # new run, so the run of elements 4..7 is written and the new one is cut.
    eng.write(ivm.pool_addr(VS2), ivm.gs_index_words([0, 1, 2, 3, 4, 5, 6, 7])[0])
    eng.write(ivm.pool_addr(VS2 + 1), ivm.gs_index_words([4, 5, 6, 7])[0])
    scatter = gs_cmd(ivm.OP_SCATTER, 1, 12, 16, vd=50)
    eng.write(ivm.pool_addr(VS1 + 2), 0)
    eng.poison(VS1 + 2)
    push(eng, 2, scatter)
    result = eng.retired(2)
    assert (result.kind, result.err, result.written) == ("error", ivm.ERR_UNCORRECTABLE, 8)
    assert eng.read(page(2, ivm.ERR_DETAIL)) == ("ack", ivm.ERR_UNCORRECTABLE | 8 << 16)
    assert [addr for addr, _ in result.writes] == [50, 51]


def test_engine_second_configuration():
    page = ivm.chan_addr
    eng = ivm.Engine(channels=3, nreg=1024, slice_steps=5, fifo_depth=2, scrub_interval=16)
    assert eng.read(ivm.global_addr(ivm.G_PARAMS)) == (
        "ack", 3 | 1024 << 8 | 64 << 24 | 5 << 32 | 2 << 40 | 16 << 48)
    assert eng.read(page(2, ivm.RD_WINDOW)) == ("ack", 1023 << 32)
    assert eng.read(page(3, ivm.STATUS)) == ("err", None)
    assert eng.read(ivm.pool_addr(1023)) == ("ack", 0)
    assert eng.read(ivm.pool_addr(1024)) == ("err", None)
    # FIFO of two: a halted channel queues two and refuses the third.
    push(eng, 1, cmd(opcode=1, vd_head=1024, count=8))
    assert eng.retired(1).err == ivm.ERR_RANGE
    good = gs_cmd(ivm.OP_SCATTER, 0, 16, 64, vd=1000, vs1=900, vs2=950)
    assert push(eng, 1, good) == push(eng, 1, good) == ("ack", None)
    assert push(eng, 1, good) == ("err", None)
    kind, value, _ = eng.expect_read(page(1, ivm.STATUS))
    assert value >> 12 & 0x1F == 2 | 1 << 4
    eng.write(page(1, ivm.CONTROL), ivm.CONTROL_FLUSH)
    # Gather and scatter near the top of the larger pool.
    for reg in range(8):
        eng.write(ivm.pool_addr(900 + reg), 0x0101_0101_0101_0101 * (reg + 1))
    eng.write(ivm.pool_addr(950), ivm.gs_index_words([63, 0, 8, 9])[0])
    top = gs_cmd(ivm.OP_GATHER, 0, 4, 64, vd=1023, vs1=900, vs2=950)
    assert ivm.check(top, 0, eng.windows(0), {}, 1024) == ("start", 0)
    push(eng, 0, top)
    assert eng.retired(0).kind == "done"
    assert eng.pool[1023] == words([8, 1, 2, 2], 8)[0]
    assert eng.gs_cycle_bound(top) == ivm.gs_cycle_bound(top, eng.pool, 16)
    assert ivm.check(gs_cmd(ivm.OP_SCATTER, 0, 4, 9, vd=1023, vs1=900, vs2=950), 0,
                     eng.windows(0), {}, 1024) == ("reject", ivm.ERR_RANGE)
    for bad in (dict(channels=9), dict(nreg=768), dict(slice_steps=0), dict(fifo_depth=3),
                dict(scrub_interval=15)):
        with pytest.raises(ValueError):
            ivm.Engine(**bad)


# ---------------------------------------------------------------------------
# Protected data stores: gather/scatter queue parity, accumulator SECDED
# ---------------------------------------------------------------------------
def test_store_registers_and_codes():
    eng = ivm.Engine()
    assert (ivm.ERR_GS_PARITY, ivm.ERR_ACC_ECC) == (7, 8)
    assert (ivm.G_GS_PARITY, ivm.G_DATA_ECC) == (0x70, 0x78) and ivm.GLOBAL_LAST == 0x78
    for offset in (ivm.G_GS_PARITY, ivm.G_DATA_ECC):
        assert offset in ivm.GLOBAL_READ_ONLY and offset not in ivm.GLOBAL_FAULT_REGS
        assert eng.read(ivm.global_addr(offset)) == ("ack", 0)
        assert eng.write(ivm.global_addr(offset), 1) == ("err", None)
        # Pool and TMR upsets do not move them: still determined.
        eng.note_upset()
        assert eng.read(ivm.global_addr(offset)) == ("ack", 0)
    assert eng.read(ivm.global_addr(0x80)) == ("err", None)
    with pytest.raises(ValueError):
        ivm.GsParityHit("queue", 0)


def test_gs_parity_hits_by_hand():
    pool = [0] * NREG
    # Gather int16, 4 registers, identity indices except element 9 -> 40
    # (source word 10, read between source words 2 and 2 again).
    indices = list(range(16))
    indices[9] = 40
    ivm.gs_load(pool, VS2, indices, 16)
    ivm.gs_load(pool, VS1, list(range(100, 164)), 16)
    gather = gs_cmd(ivm.OP_GATHER, 1, 16, 64)
    clean = ivm.gs_trace(gather, pool)
    assert clean.source_addrs == [VS1, VS1 + 1, VS1 + 2, VS1 + 10, VS1 + 2, VS1 + 3]

    def cut(kind, number, command=gather):
        trace = ivm.gs_trace(command, pool, parity=ivm.GsParityHit(kind, number))
        assert trace.aborted and trace.cause == "parity"
        assert (trace.entries[-1].write, trace.entries[-1].aborted) == (False, True)
        return trace.written

    # Index word 2 holds elements 8..11: register 2 is the first to need it.
    assert cut("index", 2) == 2
    # The fifth source read (word 2 again, for element 10) is register 2's.
    assert cut("source", 4) == 2
    assert cut("source", 5) == 3
    assert cut("element", 15) == 3 and cut("element", 0) == 0
    # The tail of a partial last register is its only destination read.
    assert cut("dest", 0, gs_cmd(ivm.OP_GATHER, 1, 14, 64)) == 3
    # A hit that names nothing of the command leaves it whole.
    assert not ivm.gs_trace(gather, pool, parity=ivm.GsParityHit("dest", 0)).aborted
    # Scatter int16: runs on words 0, 2, 0 (forwarded), 5.
    ivm.gs_load(pool, VS2, [0, 1, 8, 9, 2, 3, 20, 21], 16)
    scatter = gs_cmd(ivm.OP_SCATTER, 1, 8, 64)
    clean = ivm.gs_trace(scatter, pool)
    assert [e.addr for e in clean.entries] == [VD, VD + 2, VD, VD + 5]
    assert clean.dest_addrs == [VD, VD + 2, VD + 5] and clean.forwarded == 1
    assert cut("forward", 0, scatter) == 4        # run 2 takes its base from run 0
    assert cut("dest", 2, scatter) == 6           # run 3's merge read
    assert cut("dest", 0, scatter) == 0
    assert cut("element", 5, scatter) == 4
    # Source register 1 (elements 4..7): its first element ends run 1, which is written.
    assert cut("source", 1, scatter) == 4
    assert cut("index", 1, scatter) == 2          # run 1 is open at element 4
    assert not ivm.gs_trace(scatter, pool, parity=ivm.GsParityHit("forward", 1)).aborted


@pytest.mark.parametrize("opcode", [ivm.OP_GATHER, ivm.OP_SCATTER])
def test_gs_parity_cut_equals_poisoned_word(opcode):
    """A parity error in the entry of an index word, or of a scatter source
    word, cuts the command where the same word read uncorrectable does."""
    rng = random.Random(77 + opcode)
    for trial in range(60):
        pool = random_pool(300 + trial)
        ew16 = rng.randrange(2)
        lanes = 4 if ew16 else 8
        count = rng.randint(1, 40)
        limit = rng.randint(1, 48)
        ivm.gs_load(pool, VS2, [rng.randrange(limit + 4) for _ in range(count)], 16)
        command = gs_cmd(opcode, ew16, count, limit)
        for word in range(-(-count // 4)):
            hit = ivm.gs_trace(command, pool, parity=ivm.GsParityHit("index", word))
            poisoned = ivm.gs_trace(command, pool, frozenset({VS2 + word}))
            assert (hit.written, hit.flags, hit.entries) == (
                poisoned.written, poisoned.flags, poisoned.entries)
            assert (hit.cause, poisoned.cause) == ("parity", "poison")
        if opcode == ivm.OP_SCATTER:
            for reg in range(-(-count // lanes)):
                hit = ivm.gs_trace(command, pool, parity=ivm.GsParityHit("source", reg))
                poisoned = ivm.gs_trace(command, pool, frozenset({VS1 + reg}))
                assert (hit.written, hit.entries) == (poisoned.written, poisoned.entries)


def test_engine_gs_parity_abort_and_resume():
    page = ivm.chan_addr
    eng = ivm.Engine()
    for reg, word in enumerate(words(list(range(1, 65)), 16)):
        eng.write(ivm.pool_addr(VS1 + reg), word)
    for reg, word in enumerate(ivm.gs_index_words(list(range(32)))):
        eng.write(ivm.pool_addr(VS2 + reg), word)
    gather = gs_cmd(ivm.OP_GATHER, 1, 32, 64, vd=50) | 0x5A << 56
    push(eng, 3, gather)
    eng.started(3)
    eng.gs_parity_error(3, "index", 5)
    with pytest.raises(AssertionError):
        eng.gs_parity_error(3, "index", 6)       # one per command
    assert eng.read(ivm.global_addr(ivm.G_GS_PARITY)) == ("ack", None)   # not yet retired
    result = eng.retired(3)
    assert (result.kind, result.err, result.written) == ("error", ivm.ERR_GS_PARITY, 5)
    assert [addr for addr, _ in result.writes] == [50, 51, 52, 53, 54]
    assert eng.read(page(3, ivm.ERR_DETAIL)) == ("ack", ivm.ERR_GS_PARITY | 0x5A << 8 | 5 << 16)
    assert eng.read(page(3, ivm.IRQ_STATUS)) == ("ack", ivm.IRQ_ERROR)
    assert eng.irq_expected(3) and eng.chan[3].halted
    assert eng.read(ivm.global_addr(ivm.G_GS_PARITY)) == ("ack", 1)
    # Nothing is left in the pool: no fault counter moves, the word reads back.
    assert not eng.upsets_injected and not eng.poisoned
    assert eng.read(ivm.global_addr(ivm.G_ECC_UNCORR)) == ("ack", 0)
    eng.write(page(3, ivm.IRQ_STATUS), 0x7)
    eng.write(page(3, ivm.CONTROL), ivm.CONTROL_RESUME)
    push(eng, 3, gather)
    assert eng.retired(3).kind == "done"
    assert eng.pool[57] == words([29, 30, 31, 32], 16)[0]
    assert eng.read(ivm.global_addr(ivm.G_GS_PARITY)) == ("ack", 1)
    # Only a gather or scatter holds the queues.
    push(eng, 4, cmd(opcode=1, vd_head=300, vs1_head=0, vs2_head=8, count=8))
    with pytest.raises(AssertionError):
        eng.gs_parity_error(4, "index", 0)
    eng.retired(4)
    # A poisoned word that stops the command first leaves the count to timing.
    eng.poison(VS2)
    push(eng, 5, gather)
    eng.gs_parity_error(5, "index", 3)
    assert eng.retired(5).err == ivm.ERR_UNCORRECTABLE
    assert eng.read(ivm.global_addr(ivm.G_GS_PARITY)) == ("ack", None)
    eng.reset()
    assert eng.read(ivm.global_addr(ivm.G_GS_PARITY)) == ("ack", 0)


def test_engine_accumulator_upsets():
    page = ivm.chan_addr
    eng = ivm.Engine()
    first, second = list(range(-64, 64)), [3 * v - 7 for v in range(128)]
    for reg, word in enumerate(words(first, 16)):
        eng.write(ivm.pool_addr(100 + reg), word)
    for reg, word in enumerate(words(second, 16)):
        eng.write(ivm.pool_addr(200 + reg), word)
    dot = cmd(opcode=ivm.OP_DOT, ew16=1, vd_head=10, vs1_head=100, vs2_head=200, count=128,
              tag=0x33)
    want = int(np.dot(np.array(first, dtype=np.int64), np.array(second, dtype=np.int64)))
    eng.write(ivm.pool_addr(10), 0x1234)
    # One bit: corrected on use, the result as without the upset.
    push(eng, 1, dot)
    eng.acc_upset(1, 1)
    assert eng.read(ivm.global_addr(ivm.G_DATA_ECC)) == ("ack", None)
    assert eng.retired(1).kind == "done"
    assert eng.pool[10] == want & ivm.WORD_MASK
    assert eng.read(ivm.global_addr(ivm.G_DATA_ECC)) == ("ack", 1)
    # Two bits: ACC_ECC before the write, nothing written, the channel halts.
    eng.write(ivm.pool_addr(10), 0x1234)
    push(eng, 1, dot)
    eng.acc_upset(1, 2)
    result = eng.retired(1)
    assert (result.kind, result.err, result.written, result.writes) == (
        "error", ivm.ERR_ACC_ECC, 0, [])
    assert eng.pool[10] == 0x1234 and eng.chan[1].halted
    assert eng.read(page(1, ivm.ERR_DETAIL)) == ("ack", ivm.ERR_ACC_ECC | 0x33 << 8)
    assert eng.read(ivm.global_addr(ivm.G_DATA_ECC)) == ("ack", 1 | 1 << 32)
    assert not eng.upsets_injected
    eng.write(page(1, ivm.IRQ_STATUS), 0x7)
    eng.write(page(1, ivm.CONTROL), ivm.CONTROL_RESUME)
    push(eng, 1, dot)
    assert eng.retired(1).kind == "done" and eng.pool[10] == want & ivm.WORD_MASK
    with pytest.raises(ValueError):
        eng.acc_upset(1, 3)
    push(eng, 2, gs_cmd(ivm.OP_GATHER, 1, 4, 8))
    with pytest.raises(AssertionError):
        eng.acc_upset(2, 1)                      # only a DOT has a partial accumulator


def test_gs_bound_at_the_second_parameter_set():
    """The corrected bound at S = 4796 (the int8 random scatter of 256
    registers) and SCRUB_INTERVAL = 16: ceil(4820 / 15) = 322 scrub slots."""
    pool = [0] * 1024
    ivm.gs_load(pool, 0, ivm.gs_indices_identity(64), 16)
    total = ivm.gs_slot_count(gs_cmd(ivm.OP_GATHER, 1, 64, 64, vd=400, vs1=200, vs2=0), pool).total
    assert total == 48
    assert 4796 + -(-(4796 + 24) // 15) + 24 == 5142
    for interval in (16, 64, 65535):
        bound = ivm.gs_cycle_bound(gs_cmd(ivm.OP_GATHER, 1, 64, 64, vd=400, vs1=200, vs2=0),
                                   pool, interval)
        scrub = bound - total - 24
        # The scrub term covers one slot per interval of the whole duration.
        assert scrub * interval >= bound and (scrub - 1) * (interval - 1) < total + 24
