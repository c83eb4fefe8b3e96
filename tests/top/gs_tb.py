"""Top-level tests of gather and scatter through Wishbone: directed edge cases
against the model and NumPy, preemption with a waiting reader, double-bit
upsets, the FLAG interrupt, the cycle bound and the slice wait."""
import cocotb
import numpy as np

from model import iv_model as ivm
from tb_env import SETTLE
from top_tb import backdoor_elements, command, measure, new_env, random_elements, record_target

GATHER, SCATTER = ivm.OP_GATHER, ivm.OP_SCATTER
OP_TEXT = {GATHER: "gather", SCATTER: "scatter"}


def lanes_of(ew16):
    return 4 if ew16 else 8


def regs_for(elements, lanes):
    return -(-elements // lanes)


# ---------------------------------------------------------------------------
# NumPy reference, written from the operation table of the specification
# ---------------------------------------------------------------------------
def numpy_gather(source, indices, length, old):
    """vd[i] = source[idx[i]] if idx[i] < length else 0; lanes past the count
    keep `old`. Returns (destination elements, any index out of range)."""
    idx = np.asarray(indices, dtype=np.int64)
    inside = idx < length
    picked = np.zeros(len(idx), dtype=np.int64)
    picked[inside] = np.asarray(source, dtype=np.int64)[idx[inside]]
    result = np.array(old, dtype=np.int64)
    result[:len(idx)] = picked
    return result, bool((~inside).any())


def numpy_scatter(source, indices, length, old):
    """vd[idx[i]] = source[i] for idx[i] < length, the last i winning on
    duplicates. Returns (destination elements, any index out of range)."""
    idx = np.asarray(indices, dtype=np.int64)
    inside = np.flatnonzero(idx < length)
    result = np.array(old, dtype=np.int64)
    newest_first = inside[::-1]
    targets, first_seen = np.unique(idx[newest_first], return_index=True)
    result[targets] = np.asarray(source, dtype=np.int64)[newest_first[first_seen]]
    return result, len(inside) < len(idx)


def random_words(nprng, count):
    return [int(w) for w in nprng.integers(0, 1 << 63, count, dtype=np.uint64) * 2
            + nprng.integers(0, 2, count, dtype=np.uint64)]


def index_words(indices):
    return ivm.pack_elements([int(i) & 0xFFFF for i in indices], 16)


class GsCase:
    """One gather or scatter with its operands: loads them through the pool
    window, pushes the command and checks the result against NumPy."""

    def __init__(self, op, ew16, indices, length, vd, vs1, vs2, nprng, tag=0):
        self.op = op
        self.ew16 = ew16
        self.bits = 16 if ew16 else 8
        self.lanes = lanes_of(ew16)
        self.indices = [int(i) for i in indices]
        self.count = len(self.indices)
        self.length = length
        self.vd, self.vs1, self.vs2 = vd, vs1, vs2
        self.tag = tag
        source_count = length if op == GATHER else self.count
        self.source = random_elements(nprng, max(source_count, 4), self.bits)[:source_count]
        self.dest_regs = regs_for(self.count if op == GATHER else length, self.lanes)
        self.old_words = random_words(nprng, self.dest_regs)
        self.old = np.array(ivm.unpack_elements(self.old_words, self.bits), dtype=np.int64)

    def cmd(self, tag=None):
        return command(self.op, vd=self.vd, vs1=self.vs1, vs2=self.vs2, count=self.count,
                       ew16=self.ew16, scalar=self.length, tag=self.tag if tag is None else tag)

    def pool_image(self):
        words = {}
        source_words = ivm.pack_elements([int(v) for v in self.source], self.bits)
        words.update({self.vs1 + k: w for k, w in enumerate(source_words)})
        words.update({self.vs2 + k: w for k, w in enumerate(index_words(self.indices))})
        words.update({self.vd + k: w for k, w in enumerate(self.old_words)})
        return words

    def expected(self, elements=None):
        """NumPy result of the first `elements` elements (all by default)."""
        used = self.indices if elements is None else self.indices[:elements]
        if self.op == GATHER:
            return numpy_gather(self.source, used, self.length, self.old)
        return numpy_scatter(self.source, used, self.length, self.old)

    def describe(self):
        return (f"{OP_TEXT[self.op]} int{self.bits} count {self.count} s {self.length} "
                f"indices {self.indices[:12]}{'...' if self.count > 12 else ''}")

    async def load(self, env):
        await env.load_pool(self.pool_image())

    def check_numpy(self, env, elements=None, what="", skip_reg=None):
        """The destination in the pool against NumPy; `skip_reg` (a word left
        uncorrectable) is not compared."""
        want, _ = self.expected(elements)
        if not self.dest_regs:
            return
        got = backdoor_elements(env, self.vd, self.dest_regs * self.lanes, self.bits)
        if skip_reg is not None and 0 <= skip_reg - self.vd < self.dest_regs:
            lanes = slice((skip_reg - self.vd) * self.lanes, (skip_reg - self.vd + 1) * self.lanes)
            got[lanes] = want[lanes]
        if not np.array_equal(got, want):
            first = int(np.flatnonzero(got != want)[0])
            raise AssertionError(f"{self.describe()}{what}: element {first} is {got[first]}, "
                                 f"NumPy {want[first]}")
        env.stats["gather/scatter results checked against NumPy"] += 1


async def clear_channel(env, chan):
    """Sticky flags and IRQ status to zero on an idle channel."""
    await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_CLEAR_FLAGS)
    await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)


async def run_case(env, chan, case):
    """Load, clear, push, wait, then every register and pool word against the
    model and the destination and the flag against NumPy."""
    await case.load(env)
    await clear_channel(env, chan)
    before = env.model.chan[chan].retired
    env.push_ops(chan, case.cmd())
    await env.wait_retired(chan, before + 1, 20_000)
    await env.check_everything()
    result = env.model.retirements[-1]
    assert result.kind == "done", f"{case.describe()}: retired {result.kind} {result.err}"
    case.check_numpy(env)
    _, flagged = case.expected()
    status = await env.read(ivm.chan_addr(chan, ivm.STATUS))
    bit = ivm.FLAG_GATHER_OOR if case.op == GATHER else ivm.FLAG_SCATTER_OOR
    got = status.data >> 8 & 0x3
    assert got == (bit if flagged else 0), (
        f"{case.describe()}: STATUS.FLAGS {got:#x}, NumPy says out of range: {flagged}")


# Operand placement of the directed cases (all fit the default pool).
VS1_AT, VS2_AT, VD_AT = 0, 128, 256


def directed_gathers(nprng):
    cases = [
        # Index s - 1 reads the last source element, s and beyond write zero.
        (1, [0, 9, 10, 11, 65535, 3, 9, 10, 0, 5, 2, 1], 10),
        (0, [16, 17, 0, 1, 15, 16, 17, 18, 2, 8, 7, 9, 16, 16, 3, 4, 5, 17, 6], 17),
        # Count 1, both widths, in range and at s.
        (1, [4], 5), (0, [5], 5), (0, [0], 1), (1, [3], 3),
        # Partial tails: identity and reversed, across register boundaries.
        (1, list(range(23)), 23), (0, list(range(28, -1, -1)), 29),
        # Every index out of range, and a zero source length (no vs1 group).
        (0, [5, 6, 100, 65535, 5, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17], 5),
        (1, [0, 1, 2, 3, 4, 5, 6], 0),
        # Consecutive elements on one word share a read; out-of-range ones between them.
        (0, [24, 100, 25, 100, 26, 31, 32, 33, 39, 24, 65535, 25, 8, 9, 40, 41, 47, 0], 64),
        (1, [int(v) for v in nprng.integers(0, 30, 37)], 24),
    ]
    return [GsCase(GATHER, ew16, idx, length, VD_AT, VS1_AT, VS2_AT, nprng, tag=0x40 + number)
            for number, (ew16, idx, length) in enumerate(cases)]


def forwarding_indices():
    """Runs that alternate between word 0 and words 1 to 8 (word 0 is
    forwarded from a run two back), then a second pass over words 1 to 8
    more than seven runs later (read from the pool again)."""
    first = []
    for lane in range(8):
        first += [lane, 8 * (lane + 1)]
    second = []
    for word in range(1, 9):
        second += [8 * word + 1, 72 + word % 8]
    return first + second


def directed_scatters(nprng):
    cases = [
        # All indices equal: the last element wins.
        (1, [5] * 8, 16), (0, [13] * 24, 40),
        # Duplicates interleaved with other indices.
        (0, [3, 7, 3, 20, 7, 3, 0, 20, 23, 1, 3, 7, 7, 20, 5, 3, 22, 0, 23, 3], 24),
        # Out-of-range elements: s - 1 written, s and beyond skipped.
        (1, [8, 9, 0, 65535, 4, 9, 8, 100, 1, 2], 9),
        # Count 1, both widths: in range, s - 1, at s.
        (1, [2], 4), (0, [7], 8), (0, [8], 8),
        # Partial tails of the source and of the destination group.
        (1, [int(v) for v in nprng.integers(0, 20, 13)], 18),
        (0, [int(v) for v in nprng.integers(0, 31, 19)], 29),
        # Every index out of range, and a zero destination length.
        (0, [8, 9, 10, 200, 65535, 8, 8, 30, 11, 12, 13, 14, 15, 16, 17, 18], 8),
        (1, [0, 1, 2, 3, 4], 0),
        # Whole words hit in order: written without a merge read.
        (1, list(range(16)), 16), (0, list(range(8, 24)) + list(range(8)), 24),
        # Forwarding window and its end.
        (0, forwarding_indices(), 80),
        # One run over a whole word with skipped elements inside it.
        (0, [0, 1, 99, 2, 3, 99, 4, 5, 6, 7, 99], 16),
    ]
    return [GsCase(SCATTER, ew16, idx, length, VD_AT, VS1_AT, VS2_AT, nprng, tag=0x60 + number)
            for number, (ew16, idx, length) in enumerate(cases)]


@cocotb.test()
async def test_gather_directed(dut):
    """Gather edge cases, every result against the model and NumPy."""
    env = await new_env(dut)
    nprng = np.random.default_rng(61)

    async def body():
        for number, case in enumerate(directed_gathers(nprng)):
            await run_case(env, number % env.channels, case)

    await env.guarded(body(), 60_000)
    env.finish()


@cocotb.test()
async def test_scatter_directed(dut):
    """Scatter edge cases, every result against the model and NumPy."""
    env = await new_env(dut)
    nprng = np.random.default_rng(62)

    async def body():
        for number, case in enumerate(directed_scatters(nprng)):
            await run_case(env, (number + 3) % env.channels, case)

    await env.guarded(body(), 80_000)
    env.finish()


# ---------------------------------------------------------------------------
# Gathers and scatters on several channels at once
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_gs_concurrent(dut):
    """Scatters with many duplicates (runs revisit their words inside and
    beyond the forwarding window) and gathers on every channel at once, so
    the slices, credits and forwarding window of the channels interleave;
    each result against NumPy and the model."""
    env = await new_env(dut)
    nprng = np.random.default_rng(68)
    channels = env.channels
    span = 20                               # registers of each operand of a channel

    async def body():
        for round_number in range(5):
            # Rounds 3 and 4: element-wise commands of the lane datapath on
            # the odd channels share the port and the write queue instead.
            cases = []
            others = []
            for chan in range(channels):
                base = chan * 3 * span
                vs1, vs2, vd = base, base + span, base + 2 * span
                ew16 = (chan + round_number) % 2
                lanes = lanes_of(ew16)
                if chan % 2 == 1 and round_number >= 3:
                    await env.load_pool({base + k: w for k, w in enumerate(
                        random_words(nprng, 2 * span))})
                    others.append((chan, command(ivm.OP_MUL, ew16=ew16, vd=vd, vs1=vs1, vs2=vs2,
                                                 count=span * lanes - 1, tag=0xB0 + chan)))
                elif chan % 2 == 0:
                    length = (2 + round_number) * lanes + 3
                    indices = nprng.integers(0, length + 2, 8 * lanes)
                    cases.append((chan, GsCase(SCATTER, ew16, indices, length, vd, vs1, vs2,
                                               nprng, tag=0x80 + chan)))
                else:
                    length = 6 * lanes
                    indices = nprng.integers(0, length + 2, 8 * lanes)
                    cases.append((chan, GsCase(GATHER, ew16, indices, length, vd, vs1, vs2,
                                               nprng, tag=0x90 + chan)))
            for chan, case in cases:
                await case.load(env)
                await clear_channel(env, chan)
            for chan, case in cases:
                env.push_ops(chan, case.cmd())
            for chan, cmd in others:
                env.push_ops(chan, cmd)
            await env.check_everything()
            for chan, case in cases:
                case.check_numpy(env, what=f" (round {round_number}, channel {chan}, all "
                                           f"channels at once)")

    await env.guarded(body(), 60_000)
    env.finish()


# ---------------------------------------------------------------------------
# Preemption while another channel waits on the destination
# ---------------------------------------------------------------------------
class SliceLog:
    """Cycles at which the sequencer's current channel changes."""

    def __init__(self, env):
        self.dut = env.dut
        self.slices = []

    def __call__(self, cycle):
        if int(self.dut.seq_obs_valid.value):
            chan = int(self.dut.seq_obs_chan.value)
            if not self.slices or self.slices[-1][1] != chan:
                self.slices.append((cycle, chan))


async def preempted_round(env, writer, writer_chan, other_cmd, other_chan, reader_cmd, reader_chan,
                          reader_check, log):
    await writer.load(env)
    await clear_channel(env, writer_chan)
    first_retire = len(env.retire_log)
    first_start = len(env.start_log)
    env.push_ops(writer_chan, writer.cmd())
    env.push_ops(other_chan, other_cmd)
    await env.wait_until(lambda: env.model.chan[writer_chan].head_started, 2_000, "writer start")
    await env.cycles(100)
    assert env.model.chan[writer_chan].fifo, "the writer finished before the reader was pushed"
    env.push_ops(reader_chan, reader_cmd)
    await env.cycles(40)
    status = await env.read(ivm.chan_addr(reader_chan, ivm.STATUS), check=False)
    assert status.data & 0x7 == ivm.CH_WAITING, f"reader STATE {status.data & 7}, not WAITING"
    assert env.model.chan[writer_chan].head_started and env.model.chan[writer_chan].fifo, (
        "test needs the writer still active while the reader waits")
    await env.check_everything(bus_pool=True)
    retire = {chan: cycle for cycle, chan, _, _ in env.retire_log[first_retire:]}
    start = {chan: cycle for cycle, chan in env.start_log[first_start:]}
    assert start[reader_chan] >= retire[writer_chan], (
        f"reader started at {start[reader_chan]}, writer retired at {retire[writer_chan]}")
    writer_slices = [cycle for cycle, owner in log.slices
                     if owner == writer_chan and start[writer_chan] <= cycle < retire[writer_chan]]
    assert len(writer_slices) >= 2, "the writer was never preempted"
    writer.check_numpy(env)
    reader_check()
    env.dut._log.info(f"{OP_TEXT[writer.op]} on channel {writer_chan} preempted "
                      f"{len(writer_slices) - 1} times; reader started "
                      f"{start[reader_chan] - retire[writer_chan]} cycles after it retired")


@cocotb.test()
async def test_gs_preempted_with_waiting_reader(dut):
    """A gather, then a scatter, runs beside a long command on another
    channel (so it is preempted by slices); a reader of its destination,
    pushed after it started, waits on the hazard until it retires and then
    sees the whole result."""
    env = await new_env(dut)
    log = SliceLog(env)
    nprng = np.random.default_rng(63)

    async def body():
        env.cycle_hooks.append(log)
        await env.load_pool({reg: w for reg, w in enumerate(random_words(nprng, env.nreg))})
        # Gather int16, 64 destination registers 0..63, source 128..191
        # (s = 256), indices 256..319 (a few out of range).
        indices = nprng.integers(0, 256, 256)
        indices[nprng.random(256) < 0.05] = 300
        gather = GsCase(GATHER, 1, indices, 256, 0, 128, 256, nprng, tag=0x71)
        sub_source = random_elements(nprng, 4 * 32, 16).astype(np.int16)
        await env.load_pool({320 + k: w for k, w in enumerate(
            ivm.pack_elements([int(v) for v in sub_source], 16))})

        def gather_reader():
            gathered, _ = gather.expected()
            with np.errstate(over="ignore"):
                want = (gathered[40:40 + 128].astype(np.int16) - sub_source).astype(np.int64)
            got = backdoor_elements(env, 448, 128, 16)
            assert np.array_equal(got, want), "reader of the gather saw a different destination"

        await preempted_round(
            env, gather, 0,
            command(ivm.OP_MUL, vd=384, vs1=129, vs2=257, count=8 * 64, tag=0x72), 2,
            command(ivm.OP_SUB, ew16=1, vd=448, vs1=10, vs2=320, count=4 * 32, tag=0x73), 1,
            gather_reader, log)
        # Scatter int8: 256 elements from 128..159 into s = 512 elements at
        # 0..63, indices 256..319 (a few out of range, many duplicates).
        indices = nprng.integers(0, 512, 256)
        indices[nprng.random(256) < 0.05] = 600
        scatter = GsCase(SCATTER, 0, indices, 512, 0, 128, 256, nprng, tag=0x74)
        dot_source = random_elements(nprng, 512, 8).astype(np.int64)
        await env.load_pool({320 + k: w for k, w in enumerate(
            ivm.pack_elements([int(v) for v in dot_source], 8))})

        def scatter_reader():
            scattered, _ = scatter.expected()
            want = int(np.dot(scattered, dot_source)) & ivm.WORD_MASK
            got = env.backdoor_word(448)[0]
            assert got == want, f"reader of the scatter: dot 0x{got:x}, NumPy 0x{want:x}"

        await preempted_round(
            env, scatter, 3,
            command(ivm.OP_ADD, ew16=1, vd=384, vs1=160, vs2=200, count=4 * 64, tag=0x75), 5,
            command(ivm.OP_DOT, vd=448, vs1=0, vs2=320, count=512, tag=0x76), 4,
            scatter_reader, log)

    await env.guarded(body(), 60_000)
    env.finish()


# ---------------------------------------------------------------------------
# Double-bit upsets in gather and scatter operands
# ---------------------------------------------------------------------------
def upset_cases(nprng):
    """(case, channel, poisoned register, where, spec cut): the cut is the
    WRITTEN figure the specification's abort rule gives."""
    cases = []
    # Gather int16, 16 destination registers: index word 5 holds the indices
    # of elements 20..23, so destination register 5 is the first write unit
    # that needs it; registers 0..4 are written.
    gather = GsCase(GATHER, 1, nprng.integers(0, 64, 64), 64, 300, 40, 100, nprng, tag=0xA1)
    cases.append((gather, 1, 100 + 5, "gather index word", 5))
    # Gather int8, 2 destination registers: elements 0..9 read source words
    # 0 and 1, element 10 is the first to use source word 5.
    indices = [int(v) for v in nprng.integers(0, 16, 16)]
    indices[10] = 40
    gather8 = GsCase(GATHER, 0, indices, 64, 310, 50, 110, nprng, tag=0xA2)
    cases.append((gather8, 3, 50 + 5, "gather source word", 1))
    # Scatter int16 into 16 registers: run 0 covers word 0 (no read), run 1
    # merges word 2 (clean read), run 2 merges word 5 (poisoned): elements
    # 0..4 written.
    scatter = GsCase(SCATTER, 1, [0, 1, 2, 3, 8, 20, 21, 40], 64, 320, 60, 120, nprng, tag=0xA3)
    cases.append((scatter, 5, 320 + 5, "scatter destination word", 5))
    # Scatter int8: run 0 is elements 0..5 (word 0), run 1 elements 6 and 7
    # (word 1) is open when the walk reaches element 8, the first index of
    # the poisoned index word 2: elements 0..5 written.
    indices = [0, 1, 2, 3, 4, 5, 8, 9] + [int(v) for v in nprng.integers(0, 64, 8)]
    scatter8 = GsCase(SCATTER, 0, indices, 64, 340, 70, 130, nprng, tag=0xA4)
    cases.append((scatter8, 6, 130 + 2, "scatter index word", 6))
    return cases


@cocotb.test()
async def test_gs_double_bit_upsets(dut):
    """A double-bit upset in an index, source or destination word aborts the
    command at the write unit that needs it: the earlier units are written,
    nothing after; ERR_DETAIL, the ERROR IRQ and the halt match the model;
    after repair and RESUME the command runs whole."""
    env = await new_env(dut)
    nprng = np.random.default_rng(64)

    async def body():
        for case, chan, reg, where, spec_cut in upset_cases(nprng):
            what = f"{where} ({case.describe()})"
            await case.load(env)
            await clear_channel(env, chan)
            image = case.pool_image()
            env.flip_double(reg)
            before = len(env.model.retirements)
            env.push_ops(chan, case.cmd())
            await env.wait_until(lambda: env.model.chan[chan].halted, 10_000, f"abort: {what}")
            result = env.model.retirements[before]
            assert (result.kind, result.err) == ("error", ivm.ERR_UNCORRECTABLE), (
                f"{what}: model predicts {result}")
            assert result.written == spec_cut, (
                f"{what}: model cut {result.written}, the abort rule gives {spec_cut}")
            await env.check_everything()     # ERR_DETAIL, STATUS halted, IRQ, pool
            assert int(dut.irq_o.value) >> chan & 1, f"{what}: ERROR IRQ not raised"
            assert int(dut.irq_fault_o.value), f"{what}: fault IRQ not raised"
            # The cut against NumPy: the written part as computed, the rest old.
            if case.op == GATHER:
                want, _ = case.expected()
                keep = spec_cut * case.lanes
                want[keep:] = case.old[keep:]
                got = backdoor_elements(env, case.vd, case.dest_regs * case.lanes, case.bits)
                assert np.array_equal(got, want), f"{what}: destination past the cut changed"
            else:
                case.check_numpy(env, elements=spec_cut, what=f" cut at {spec_cut}", skip_reg=reg)
            # Repair the word, clear, resume; the same command runs whole.
            await env.write(ivm.pool_addr(reg), image[reg])
            await env.load_pool({case.vd + k: w for k, w in enumerate(case.old_words)})
            await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
            await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_RESUME)
            env.push_ops(chan, case.cmd(tag=case.tag + 0x10))
            await env.wait_retired(chan, env.model.chan[chan].retired + 1, 10_000)
            await env.check_everything()
            assert env.model.retirements[-1].kind == "done"
            case.check_numpy(env, what=" after RESUME")
        fault = await env.read(ivm.global_addr(ivm.G_FAULT_IRQ_STATUS), check=False)
        assert fault.data & 1, "FAULT_IRQ_STATUS.UNCORR not set"
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 80_000)
    env.finish()


# ---------------------------------------------------------------------------
# FLAG interrupt and CLEAR_FLAGS
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_gs_flag_irq(dut):
    """Out-of-range indices set the sticky flags and IRQ_STATUS.FLAG; with
    IRQ_ENABLE.FLAG the channel's IRQ rises; CLEAR_FLAGS clears the flags but
    not the IRQ status bit; a flag never halts the channel."""
    env = await new_env(dut)
    nprng = np.random.default_rng(65)
    chan = 2 % env.channels

    async def step(case, irq_enable, want_irq, what):
        await case.load(env)
        await env.write(ivm.chan_addr(chan, ivm.IRQ_ENABLE), irq_enable)
        env.push_ops(chan, case.cmd())
        await env.wait_retired(chan, env.model.chan[chan].retired + 1, 10_000)
        await env.check_everything()        # STATUS.FLAGS, IRQ_STATUS, irq_o vs the model
        if want_irq is not None:
            assert bool(int(dut.irq_o.value) >> chan & 1) == want_irq, f"{what}: irq_o"
        case.check_numpy(env)

    async def body():
        await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
        gather_oor = GsCase(GATHER, 1, [0, 4, 1, 3], 4, 200, 10, 20, nprng, tag=0x31)
        gather_in = GsCase(GATHER, 0, [0, 3, 1, 2, 3, 3, 0, 1], 4, 200, 10, 20, nprng, tag=0x32)
        scatter_oor = GsCase(SCATTER, 0, [1, 9, 2], 8, 200, 10, 20, nprng, tag=0x33)
        await step(gather_oor, ivm.IRQ_FLAG, True, "gather out of range, FLAG enabled")
        status = await env.read(ivm.chan_addr(chan, ivm.STATUS))
        assert status.data >> 8 & 3 == ivm.FLAG_GATHER_OOR and status.data & 7 == ivm.CH_IDLE
        await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_CLEAR_FLAGS)
        await env.cycles(SETTLE + 2)
        await env.check_everything()        # flags 0, IRQ_STATUS.FLAG still set
        assert int(dut.irq_o.value) >> chan & 1, "CLEAR_FLAGS cleared the FLAG IRQ"
        await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), ivm.IRQ_FLAG | ivm.IRQ_DONE)
        await env.cycles(SETTLE + 2)
        assert not int(dut.irq_o.value) >> chan & 1, "FLAG IRQ not cleared by IRQ_STATUS"
        await step(gather_in, ivm.IRQ_FLAG, False, "gather in range: no flag")
        await step(scatter_oor, ivm.IRQ_FLAG, True, "scatter out of range")
        status = await env.read(ivm.chan_addr(chan, ivm.STATUS))
        assert status.data >> 8 & 3 == ivm.FLAG_SCATTER_OOR
        # With only DONE enabled the flag is in IRQ_STATUS but the IRQ is DONE's.
        await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
        await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_CLEAR_FLAGS)
        await step(gather_oor, ivm.IRQ_DONE, True, "gather out of range, DONE enabled")
        await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), ivm.IRQ_DONE)
        await env.cycles(SETTLE + 2)
        assert not int(dut.irq_o.value) >> chan & 1, "IRQ high with FLAG disabled"
        # The flag is still set: a second out-of-range command, FLAG enabled;
        # IRQ_STATUS and irq_o as the model has them.
        await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
        await step(gather_oor, ivm.IRQ_FLAG, None,
                   "second out-of-range gather with the flag still set")

    await env.guarded(body(), 20_000)
    env.finish()


# ---------------------------------------------------------------------------
# Targets: the gather/scatter cycle bound and the slice wait
# ---------------------------------------------------------------------------
PATTERNS = ("identity", "random", "all-equal")


def target_indices(pattern, count, nprng):
    if pattern == "identity":
        return np.arange(count)
    if pattern == "random":
        return nprng.integers(0, count, count)
    return np.full(count, count // 2 + 3)


class PortUse:
    """Pool port grants per cycle, to show where a measured command's cycles
    went (requester bits in src_e order)."""
    NAMES = ("init", "fix", "scrub", "write queue", "bus", "command", "gather/scatter")

    def __init__(self, env):
        self.dut = env.dut
        self.grants = {}

    def __call__(self, cycle):
        self.grants[cycle] = int(self.dut.arb_src_grant.value)

    def summary(self, first, last):
        counts = {"idle": 0}
        for cycle in range(first, last + 1):
            grant = self.grants.get(cycle, 0)
            if not grant:
                counts["idle"] += 1
            for bit, name in enumerate(self.NAMES):
                if grant >> bit & 1:
                    counts[name] = counts.get(name, 0) + 1
        return ", ".join(f"{name} {count}" for name, count in counts.items())


async def gs_latency(env, regs, repeats, label, seed, select=None):
    """Gather and scatter alone on the engine, R = `regs` destination
    (gather) or source (scatter) registers, s = count: cycles from the CMD_HI
    ACK to the DONE IRQ against gs_cycle_bound. Returns the failures.
    `select(op, ew16, pattern)` picks the cases to measure (default: all);
    the index stream is drawn for every case, so a case's indices do not
    depend on the selection."""
    nprng = np.random.default_rng(seed)
    chan = env.channels - 1
    failures = []
    port = PortUse(env)
    env.cycle_hooks.append(port)
    await env.write(ivm.chan_addr(chan, ivm.IRQ_ENABLE), ivm.IRQ_DONE | ivm.IRQ_ERROR)
    for ew16 in (0, 1):
        lanes = lanes_of(ew16)
        count = regs * lanes
        index_regs = regs_for(count, 4)
        vs2, vs1 = 0, index_regs
        vd = vs1 + regs
        assert vd + regs <= env.nreg, f"R={regs} int{64 // lanes} does not fit the pool"
        source = {vs1 + k: w for k, w in enumerate(random_words(nprng, regs))}
        await env.load_pool(source)
        for op in (GATHER, SCATTER):
            for pattern in PATTERNS:
                indices = target_indices(pattern, count, nprng)
                if select is not None and not select(op, ew16, pattern):
                    continue
                await env.load_pool({vs2 + k: w for k, w in enumerate(index_words(indices))})
                cmd = command(op, vd=vd, vs1=vs1, vs2=vs2, count=count, ew16=ew16, scalar=count)
                bound = ivm.gs_cycle_bound(cmd, env.model.pool, env.scrub_interval)
                slots = ivm.gs_slot_count(cmd, env.model.pool).total
                runs = []
                for repeat in range(repeats):
                    # A different scrub phase each time.
                    await env.cycles(1 + 23 * repeat)
                    port.grants.clear()
                    cycles = await measure(env, chan, cmd, max_cycles=bound + 2_000)
                    runs.append((cycles, port.summary(env.irq_rise[chan] - cycles,
                                                      env.irq_rise[chan])))
                worst, usage = max(runs)
                name = f"{label}{OP_TEXT[op]:7s} int{64 // lanes:<2d} {pattern:9s} R={regs:3d}"
                record_target(f"{name}: worst {worst:5d} cycles of {repeats}, bound {bound} "
                              f"(S={slots}), margin {bound - worst}; port in the worst run: "
                              f"{usage}")
                if worst > bound:
                    failures.append(f"{name}: {worst} > {bound}")
    env.cycle_hooks.remove(port)
    await env.check_everything()
    return failures


@cocotb.test()
async def test_gs_latency_targets(dut):
    """At the default parameters, R = 64, with the scrubber running."""
    env = await new_env(dut)
    failures = await env.guarded(gs_latency(env, 64, 3, "", 66), 150_000)
    env.finish()
    assert not failures, "gather/scatter cycle bound missed: " + "; ".join(failures)


class SliceWaits:
    """Waits between a channel's slices of one command, from the sequencer's
    current-context outputs (the slice owner for every operation)."""

    def __init__(self, env):
        self.dut = env.dut
        self.current = None
        self.ended = {}
        self.waits = []          # (wait, channel, cycle)

    def __call__(self, cycle):
        valid = int(self.dut.seq_obs_valid.value)
        chan = int(self.dut.seq_obs_chan.value) if valid else None
        if chan != self.current:
            if self.current is not None:
                self.ended[self.current] = cycle
            if chan is not None and chan in self.ended:
                self.waits.append((cycle - self.ended.pop(chan), chan, cycle))
            self.current = chan

    def retired(self, cycle, chan, result):
        # A wait ends at the channel's next slice of the same command only.
        self.ended.pop(chan, None)


@cocotb.test()
async def test_slice_wait_with_gather_scatter(dut):
    """Eight channels saturated with a mix of random-index int8 scatters
    (the most port slots a register), random-index int8 gathers and int16
    adds: no channel waits more than 400 cycles between its slices."""
    env = await new_env(dut)
    assert env.channels == 8, "the slice-wait target is stated for eight channels"
    nprng = np.random.default_rng(67)
    monitor = SliceWaits(env)
    kinds = {0: SCATTER, 1: GATHER, 2: SCATTER, 3: ivm.OP_ADD, 4: SCATTER, 5: GATHER,
             6: SCATTER, 7: ivm.OP_ADD}
    state = {"running": True}

    def mix_command(chan, tag):
        vd = 96 + 48 * chan
        if kinds[chan] == SCATTER:      # 128 elements into s = 384, indices 48..79
            return command(SCATTER, vd=vd, vs1=0, vs2=48, count=128, scalar=384, tag=tag)
        if kinds[chan] == GATHER:       # 128 elements from s = 384, indices 48..79
            return command(GATHER, vd=vd, vs1=0, vs2=48, count=128, scalar=384, tag=tag)
        return command(ivm.OP_ADD, ew16=1, vd=vd, vs1=0, vs2=48, count=4 * 48, tag=tag)

    async def body():
        await env.load_pool({reg: w for reg, w in enumerate(random_words(nprng, 48))})
        await env.load_pool({48 + k: w for k, w in enumerate(
            index_words(nprng.integers(0, 384, 4 * 48)))})
        env.cycle_hooks.append(monitor)
        env.retire_hooks.append(monitor.retired)
        stop = env.cycle + 25_000

        async def driver(chan):
            tag = 0
            while env.cycle < stop:
                ch = env.model.chan[chan]
                await env.wait_until(lambda: len(ch.fifo) <= env.fifo_depth - 2, 100_000, "space")
                tag = (tag + 1) & 0xFF
                await env.push(chan, mix_command(chan, tag))

        drivers = [cocotb.start_soon(driver(chan)) for chan in range(8)]
        for task in drivers:
            await task
        await env.check_everything()

    await env.guarded(body(), 60_000)
    waits = monitor.waits
    worst = max(waits) if waits else (None, None, None)
    per_kind = {}
    for wait, chan, _ in waits:
        name = ivm.OP_NAMES[kinds[chan]]
        per_kind[name] = max(per_kind.get(name, 0), wait)
    retired = {ivm.OP_NAMES[kinds[c]]: 0 for c in range(8)}
    for result in env.model.retirements:
        retired[ivm.OP_NAMES[ivm.decode(result.cmd).opcode]] += 1
    record_target(f"slice wait, scatter/gather/add mix: max {worst[0]} cycles (channel "
                  f"{worst[1]} at {worst[2]}) over {len(waits)} waits, worst per kind {per_kind}, "
                  f"retired {retired} (target 400)")
    env.finish()
    assert waits, "no slice waits observed"
    assert all(retired.values()), f"a kind of the mix never retired: {retired}"
    assert worst[0] <= 400, f"slice wait {worst[0]} > 400"
