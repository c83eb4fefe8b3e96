"""Upsets in the protected data stores of iron_vector at the top level: the
command store rows behind running FIFO heads, the gather/scatter queue
payloads (parity) and the partial dot accumulators (Hsiao code), each flipped
in its storage while commands run, every outcome predicted by the model."""
import random

import cocotb
import numpy as np
from cocotb.handle import Immediate

from fault_inject import FifoPayload
from fault_tb import mid_cycle, random_pool, read_global
from gs_tb import GsCase, clear_channel
from model import hsiao
from model import iv_model as ivm
from tb_env import SETTLE, TopEnv
from top_tb import backdoor_elements, command, random_elements

REFILL_IDLE = 0            # iv_cmd_fifo refill state: the head register holds the head
REFILL_FLAG_BITS = 2       # refill_t: {state, lo_corrected, lo_uncorrectable}
ACC_DATA_BITS = 48         # partial accumulator codeword: data in bits 47:0
ACC_CODE_BITS = 55         # and the 7 check bits above them


async def resume_halted(env, chans):
    """RESUME every halted channel of `chans` once its events have settled."""
    for chan in chans:
        if env.model.chan[chan].halted:
            await env.wait_until(lambda: env.cycle - env.last_event[chan] > SETTLE, 100, "settle")
            await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
            await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_RESUME)


async def run_to_empty(env, chans, max_rounds=8):
    """Let the channels run, resuming each halt, until every FIFO is empty."""
    for _ in range(max_rounds):
        await env.wait_quiescent()
        if not any(env.model.chan[chan].fifo or env.model.chan[chan].halted for chan in chans):
            return
        await resume_halted(env, chans)
    raise AssertionError(f"channels still busy after {max_rounds} resumes: {env.describe_state()}")


# ---------------------------------------------------------------------------
# Command store rows of running channels
# ---------------------------------------------------------------------------
def store_load_command(chan, number, tag):
    """Long element-wise commands (40 int16 registers) on a private destination."""
    op = (ivm.OP_ADD, ivm.OP_MUL, ivm.OP_AXPY, ivm.OP_SUB)[number % 4]
    return command(op, ew16=1, vd=96 + 44 * chan, vs1=0, vs2=40, count=4 * 40 - number,
                   scalar=3 + chan, tag=tag)


@cocotb.test()
async def test_cmd_store_upsets_while_running(dut):
    """Four channels each with a full FIFO of long commands, the heads
    running: single-bit upsets in the store rows of the entries behind the
    heads (data and check bits, both halves, one entry hit in both) and a
    double-bit upset in one half of one entry. Each corrected entry executes
    as pushed and counts once in FIFO_CORR; the double gives CMD_ECC when it
    reaches the head, nothing written, the channel halts, and RESUME runs
    the entries behind it."""
    env = TopEnv(dut, seed=45)
    await env.start()
    rng = random.Random(45)
    chans = list(range(min(4, env.channels)))
    payloads = {chan: FifoPayload(dut, chan, env.fifo_depth) for chan in chans}

    async def body():
        await random_pool(env, 45)
        assert await read_global(env, ivm.G_FIFO_CORR) == 0
        corrected = 0
        for round_number in range(3):
            tag_base = 0x40 * round_number
            for number in range(env.fifo_depth):
                for chan in chans:
                    env.push_ops(chan, store_load_command(chan, number, tag_base + 8 * chan + number))
            await env.drain()
            await env.wait_until(lambda: all(len(env.model.chan[c].fifo) == env.fifo_depth and
                                             env.model.chan[c].head_started for c in chans),
                                 2_000, "full FIFOs with running heads")
            # The push buffer writes a stored entry within two cycles of its push.
            await env.cycles(4)
            await mid_cycle(env)
            double_chan = rng.choice(chans)
            double_position = rng.randrange(1, env.fifo_depth)
            both_chan = rng.choice([chan for chan in chans if chan != double_chan])
            planted = []
            for chan in chans:
                payload = payloads[chan]
                assert payload.level() == env.fifo_depth, f"channel {chan}: level {payload.level()}"
                refill = payload.fifo.u_refill_tmr.q_o.value.to_unsigned() >> REFILL_FLAG_BITS
                assert refill == REFILL_IDLE, f"channel {chan}: a refill runs ({refill})"
                for position in range(1, env.fifo_depth):
                    slot = payload.slot_of(position)
                    if chan == double_chan and position == double_position:
                        half = rng.choice(("lo", "hi"))
                        bits = rng.sample(range(hsiao.CODE_BITS), 2)
                        payload.flip(slot, half, bits)
                        env.model.fifo_ecc_error(chan, position)
                        planted.append((chan, position, half, bits))
                        continue
                    halves = ("lo", "hi") if (chan == both_chan and position == 1) else (
                        rng.choice(("lo", "hi")),)
                    for half in halves:
                        bit = rng.choice((rng.randrange(64), 64 + rng.randrange(8)))
                        payload.flip(slot, half, [bit])
                        planted.append((chan, position, half, [bit]))
                    env.model.fifo_correctable(chan, position)
                    corrected += 1
            dut._log.info(f"round {round_number}: store upsets {planted}")
            for chan, position, half, bits in planted:
                codeword = payloads[chan].codeword(payloads[chan].slot_of(position), half)
                assert codeword is not None and hsiao.syndrome(codeword) != 0, (
                    f"channel {chan} position {position} {half}: upset not stored")
            first = len(env.model.retirements)
            await run_to_empty(env, chans)
            await env.check_everything(bus_pool=round_number == 2)
            results = env.model.retirements[first:]
            rejected = [r for r in results if r.kind == "error"]
            assert len(rejected) == 1 and rejected[0].err == ivm.ERR_CMD_ECC, rejected
            assert rejected[0].chan == double_chan and rejected[0].written == 0, rejected[0]
            assert rejected[0].tag == tag_base + 8 * double_chan + double_position
            assert sum(r.kind == "done" for r in results) == len(chans) * env.fifo_depth - 1
            count = await read_global(env, ivm.G_FIFO_CORR)
            assert count == corrected, f"FIFO_CORR {count}, {corrected} entries corrected"
        uncorr = await read_global(env, ivm.G_ECC_UNCORR)
        assert uncorr == 0, "command store upsets moved the pool's ECC_UNCORR"

    await env.guarded(body(), 120_000)
    env.finish()


# ---------------------------------------------------------------------------
# Partial dot accumulators
# ---------------------------------------------------------------------------
class AccStore:
    """The partial accumulator codewords of the lane datapath, one per
    channel: {check[6:0], data[47:0]} in plain flops."""

    def __init__(self, dut):
        self.array = dut.u_dp.acc_code_q

    def word(self, chan):
        return self.array[chan].value.to_unsigned()

    def flip(self, chan, bits):
        value = self.word(chan)
        for bit in bits:
            if not 0 <= bit < ACC_CODE_BITS:
                raise ValueError(f"accumulator bit {bit} is outside the {ACC_CODE_BITS}-bit word")
            value ^= 1 << bit
        self.array[chan].value = Immediate(value)
        return value


class SliceOwner:
    """The sequencer's current channel, and the cycle each channel last left it."""

    def __init__(self, env):
        self.dut = env.dut
        self.current = None
        self.left = {}

    def __call__(self, cycle):
        chan = int(self.dut.seq_obs_chan.value) if int(self.dut.seq_obs_valid.value) else None
        if chan != self.current:
            if self.current is not None:
                self.left[self.current] = cycle
            self.current = chan


def background_commands(env, dot_chan, tag_base):
    """Two 32-register int16 adds or axpys on every other channel, so the dot
    product is preempted between its slices."""
    for chan in range(env.channels):
        if chan == dot_chan:
            continue
        for number in range(2):
            env.push_ops(chan, command(ivm.OP_ADD if number == 0 else ivm.OP_AXPY, ew16=1,
                                       vd=136 + 40 * chan, vs1=0, vs2=64, scalar=chan + 1,
                                       count=4 * 32, tag=tag_base + 2 * chan + number))


@cocotb.test()
async def test_acc_upsets(dut):
    """A 512-element int8 dot product (64 steps, four slices) on channel 0
    while the other channels run: between two of its slices one bit of its
    partial accumulator (data or check) is flipped, and later two bits. One
    bit: the result is exact (NumPy) and DATA_ECC[31:0] counts it. Two bits:
    ACC_ECC, nothing written, ERROR IRQ, the channel halts, DATA_ECC[63:32]
    counts it; RESUME and the same command runs exact."""
    env = TopEnv(dut, seed=52)
    await env.start()
    assert env.channels == 8, "the dot product needs seven channels beside it"
    nprng = np.random.default_rng(52)
    store = AccStore(dut)
    owner = SliceOwner(env)
    env.cycle_hooks.append(owner)
    chan = 0
    dot_vd = 470
    cases = [(1, [5]), (1, [ACC_DATA_BITS + 3]), (2, [0, 47]), (2, [20, ACC_DATA_BITS + 6]),
             (1, [ACC_DATA_BITS - 1])]

    async def body():
        await random_pool(env, 52)
        for number, (bits, flip_bits) in enumerate(cases):
            first = random_elements(nprng, 512, 8)
            second = random_elements(nprng, 512, 8)
            images = {reg: word for reg, word in enumerate(
                ivm.pack_elements([int(v) for v in first], 8))}
            images.update({64 + reg: word for reg, word in enumerate(
                ivm.pack_elements([int(v) for v in second], 8))})
            await env.load_pool(images)
            old = env.model.pool[dot_vd]
            want = int(np.dot(first.astype(np.int64), second.astype(np.int64))) & ivm.WORD_MASK
            tag = 0x10 * number + 1
            dot = command(ivm.OP_DOT, vd=dot_vd, vs1=0, vs2=64, count=512, tag=tag)
            retired = env.model.chan[chan].retired
            background_commands(env, chan, 0x80 + 0x10 * (number % 2))
            env.push_ops(chan, dot)
            await env.drain()
            await env.wait_until(lambda: env.model.chan[chan].head_started, 2_000, "the dot start")
            owner.left.pop(chan, None)
            await env.wait_until(lambda: chan in owner.left, 2_000, "the dot's first slice end")
            # Its last steps leave the datapath and store their sum first.
            await env.cycles(24)
            await mid_cycle(env)
            assert owner.current != chan, "the dot product is back in the sequencer"
            assert env.model.chan[chan].retired == retired, "the dot product retired before the upset"
            before = store.word(chan)
            store.flip(chan, flip_bits)
            env.model.acc_upset(chan, bits)
            dut._log.info(f"accumulator of channel {chan} 0x{before:014x}: bits {flip_bits} "
                          f"flipped {env.cycle - owner.left[chan]} cycles after its slice")
            await env.check_everything()       # DATA_ECC, ERR_DETAIL, STATUS, IRQ, pool
            result = [r for r in env.model.retirements if r.chan == chan][-1]
            got = env.backdoor_word(dot_vd)[0]
            if bits == 1:
                assert (result.kind, result.tag) == ("done", tag), result
                assert got == want, f"dot 0x{got:016x}, NumPy 0x{want:016x}"
                continue
            assert (result.kind, result.err, result.written) == ("error", ivm.ERR_ACC_ECC, 0)
            assert got == old, "an aborted dot product wrote its destination"
            assert int(dut.irq_o.value) >> chan & 1, "ERROR IRQ not raised"
            assert not int(dut.irq_fault_o.value), "an accumulator error raised the fault IRQ"
            await resume_halted(env, [chan])
            env.push_ops(chan, command(ivm.OP_DOT, vd=dot_vd, vs1=0, vs2=64, count=512,
                                       tag=tag + 1))
            await env.check_everything()
            assert env.model.retirements[-1].kind == "done"
            assert env.backdoor_word(dot_vd)[0] == want, "the resumed dot product"
        data_ecc = await read_global(env, ivm.G_DATA_ECC)
        singles = sum(1 for bits, _ in cases if bits == 1)
        doubles = len(cases) - singles
        assert data_ecc == singles | doubles << 32, f"DATA_ECC 0x{data_ecc:x}"
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 80_000)
    env.finish()


# ---------------------------------------------------------------------------
# Gather/scatter queue payloads
# ---------------------------------------------------------------------------
class GsQueue:
    """One payload queue of the gather/scatter unit (an iv_gs_fifo): slots
    {parity, payload}; the live ones run from the read pointer for the
    ring's count (beside the index and source queues' head registers)."""

    def __init__(self, gs, name):
        self.name = name
        self.fifo = getattr(gs, name)
        self.depth = len(self.fifo.slot_q)
        self.width = len(self.fifo.slot_q[0]) - 1

    def live_slots(self):
        """Stored entries, oldest first."""
        first = self.fifo.rd_ptr_q.value.to_unsigned()
        count = self.fifo.ring_count_q.value.to_unsigned()
        return [(first + offset) % self.depth for offset in range(count)]

    def payload(self, slot):
        return self.fifo.slot_q[slot].value.to_unsigned() & ((1 << self.width) - 1)

    def flip(self, slot, bit):
        value = self.fifo.slot_q[slot].value.to_unsigned() ^ (1 << bit)
        self.fifo.slot_q[slot].value = Immediate(value)


class BackResponses:
    """Which back response of the running command each response queue slot
    holds: back responses are numbered in arrival (grant) order from the
    push of the command; a queued one keeps its number in its slot."""

    def __init__(self, env):
        self.gs = env.dut.u_gs
        self.count = 0
        self.slot_number = {}

    def reset(self):
        self.count = 0
        self.slot_number = {}

    def __call__(self, cycle):
        if int(self.gs.rsp_back.value):
            if int(self.gs.rsp_q_push.value):
                slot = self.gs.u_rsp_fifo.wr_ptr_q.value.to_unsigned()
                self.slot_number[slot] = self.count
            self.count += 1


def _index_word(payload, width, addr_bits, lanes):
    reg = payload >> (width - 1 - addr_bits) & ((1 << addr_bits) - 1)
    sub = payload >> (width - 2 - addr_bits) & 1
    return reg if lanes == 4 else 2 * reg + sub


def cut_of(case, pool, hit):
    trace = ivm.gs_trace(case.cmd(), pool, parity=hit)
    return trace.written if trace.aborted else None


def pick_index(env, case, pool, gs, least):
    """The newest queued index entry whose word is at least `least` into the command."""
    queue = GsQueue(gs, "u_idx_fifo")
    addr_bits = (env.nreg - 1).bit_length()
    # {poison, reg_idx, sub, last_reg, reg_last_word, nvalid[3], in_range[4],
    #  addr[4][AddrW], lane[4][3], pair_eq[6]}
    assert queue.width == 29 + 5 * addr_bits, f"index entry of {queue.width} bits"
    for slot in reversed(queue.live_slots()):
        word = _index_word(queue.payload(slot), queue.width, addr_bits, case.lanes)
        if word >= least:
            return queue, slot, ivm.GsParityHit("index", word)
    return None


def pick_source(env, case, pool, gs, least):
    """A queued scatter source word (found by its value in the pool)."""
    queue = GsQueue(gs, "u_src_fifo")
    values = {pool[case.vs1 + reg]: reg for reg in range(-(-case.count // case.lanes))}
    for slot in reversed(queue.live_slots()):
        reg = values.get(queue.payload(slot) & ivm.WORD_MASK)
        if reg is not None and reg >= least:
            return queue, slot, ivm.GsParityHit("source", reg)
    return None


def pick_response(tracker):
    """A queued scatter merge response: the number of its read (a scatter's
    back reads are its merge reads), checked against the word it can hold
    (the old word or one the command wrote there). A gather's back responses
    reach an assembly that waits for them and are never queued."""
    def pick(env, case, pool, gs, least):
        queue = GsQueue(gs, "u_rsp_fifo")
        trace = ivm.gs_trace(case.cmd(), pool)
        for slot in reversed(queue.live_slots()):
            number = tracker.slot_number.get(slot)
            if number is None or number < least:
                continue
            addr = trace.dest_addrs[number]
            words = {pool[addr]} | {entry.word for entry in trace.entries if entry.addr == addr}
            assert queue.payload(slot) & ivm.WORD_MASK in words, (
                f"response slot {slot}: not a word of merge read {number} (register {addr})")
            return queue, slot, ivm.GsParityHit("dest", number)
        return None
    return pick


def pick_descriptor(env, case, pool, gs, least):
    """A queued descriptor, by the destination word at the top of its
    control fields: gather, its register; scatter (a case whose runs hit
    distinct words), its run."""
    queue = GsQueue(gs, "u_desc_fifo")
    addr_bits = (env.nreg - 1).bit_length()
    entries = ivm.gs_trace(case.cmd(), pool).entries
    for slot in reversed(queue.live_slots()):
        addr = queue.payload(slot) >> (queue.width - addr_bits)
        if case.op == ivm.OP_GATHER:
            element = (addr - case.vd) * case.lanes
        else:
            runs = [entry for entry in entries if entry.write and entry.addr == addr]
            assert len(runs) <= 1, f"descriptor for word {addr}: {len(runs)} runs"
            if not runs:
                continue
            element = runs[0].first
        if 0 <= element < case.count and element >= least * case.lanes:
            return queue, slot, ivm.GsParityHit("element", element)
    return None


class FwdWord:
    """A forwarding window word of the unit: {parity, word}, slot 0 newest."""

    def __init__(self, gs, slot):
        self.name = f"fwd_word_q[{slot}]"
        self.signal = gs.fwd_word_q[slot]

    def flip(self, _slot, bit):
        self.signal.value = Immediate(self.signal.value.to_unsigned() ^ (1 << bit))


def pick_forward(env, case, pool, gs, least):
    """The newest forwarding word, when it is the run of this command that a
    later run takes as its base (the run after it on the same word, within
    the window): that use is the parity check."""
    trace = ivm.gs_trace(case.cmd(), pool)
    word = gs.fwd_word_q[0].value.to_unsigned() & ivm.WORD_MASK
    runs = [number for number, entry in enumerate(trace.entries)
            if entry.write and entry.word == word]
    if len(runs) != 1:
        return None
    run = runs[0]
    later = [number for number in range(run + 1, len(trace.entries))
             if trace.entries[number].addr == trace.entries[run].addr]
    if not later:
        return None
    for use in range(trace.forwarded):
        hit = ivm.GsParityHit("forward", use)
        cut = ivm.gs_trace(case.cmd(), pool, parity=hit)
        if cut.aborted and len(cut.entries) - 1 == later[0] and later[0] >= least:
            return FwdWord(gs, 0), 0, hit
    return None


async def parity_case(env, chan, case, picker, least, what):
    """Run `case` alone on `chan`, flip one bit of the queue entry `picker`
    chooses once it is stored, and check the abort the model predicts; then
    RESUME and run the command whole."""
    await case.load(env)
    await clear_channel(env, chan)
    pool = list(env.model.pool)
    before = len(env.model.retirements)
    env.push_ops(chan, case.cmd())
    picked = None
    retired = env.model.chan[chan].retired
    for _ in range(5_000):
        await mid_cycle(env)
        if env.model.chan[chan].retired > retired:
            break
        if not env.model.chan[chan].head_started:
            continue
        picked = picker(env, case, pool, env.dut.u_gs, least)
        if picked is not None:
            break
    assert picked is not None, f"{what}: no entry to hit before the command retired"
    queue, slot, hit = picked
    bit = env.rng.randrange(getattr(queue, "width", 64) + 1)
    queue.flip(slot, bit)
    env.model.gs_parity_error(chan, hit.kind, hit.number)
    env.dut._log.info(f"{what}: {queue.name} slot {slot} bit {bit} holds {hit}")
    await env.wait_until(lambda: env.model.chan[chan].halted, 20_000, f"{what}: the abort")
    result = [r for r in env.model.retirements[before:] if r.chan == chan][0]
    assert (result.kind, result.err) == ("error", ivm.ERR_GS_PARITY), f"{what}: model {result}"
    assert result.written == cut_of(case, pool, hit)
    await env.check_everything()     # ERR_DETAIL, STATUS halted, IRQ, GS_PARITY, the pool
    assert int(env.dut.irq_o.value) >> chan & 1, f"{what}: ERROR IRQ not raised"
    assert not int(env.dut.irq_fault_o.value), f"{what}: a parity error raised the fault IRQ"
    if case.op == ivm.OP_GATHER:
        want, _ = case.expected()
        keep = result.written * case.lanes
        want[keep:] = case.old[keep:]
        got = backdoor_elements(env, case.vd, case.dest_regs * case.lanes, case.bits)
        assert np.array_equal(got, want), f"{what}: destination past the cut changed"
    else:
        case.check_numpy(env, elements=result.written, what=f" cut at {result.written}")
    await env.load_pool({case.vd + k: w for k, w in enumerate(case.old_words)})
    await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
    await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_RESUME)
    env.push_ops(chan, case.cmd(tag=case.tag + 0x10))
    await env.wait_retired(chan, env.model.chan[chan].retired + 1, 20_000)
    await env.check_everything()
    assert env.model.retirements[-1].kind == "done", f"{what}: the resumed command"
    case.check_numpy(env, what=" after RESUME")
    return result


@cocotb.test()
async def test_gs_parity_errors(dut):
    """One bit flipped in a stored entry of each gather/scatter payload
    queue (index, source, response, descriptor, forwarding word) while the
    command runs alone: the model predicts the abort from what the entry
    holds (the write unit that needs it and everything after it unwritten,
    GS_PARITY in ERR_DETAIL with WRITTEN, ERROR IRQ, halt, the GS_PARITY
    counter); the fault IRQ stays low; RESUME runs the command whole."""
    env = TopEnv(dut, seed=53)
    await env.start()
    nprng = np.random.default_rng(53)
    responses = BackResponses(env)
    env.cycle_hooks.append(responses)
    gather, scatter = ivm.OP_GATHER, ivm.OP_SCATTER

    def sorted_distinct(count, limit, lanes):
        """Ascending indices on distinct words, a gap after each word."""
        words = np.sort(nprng.choice(limit // lanes, count, replace=False))
        return [int(word) * lanes + int(nprng.integers(0, lanes)) for word in words]

    def forwarding():
        first = []
        for lane in range(8):
            first += [lane, 8 * (lane + 1)]
        return first + [int(v) for v in nprng.integers(0, 80, 16)]

    plan = [
        ("gather index entry", GsCase(gather, 1, nprng.integers(0, 200, 160), 200, 300, 0, 100,
                                      nprng, tag=0xC1), pick_index, 4),
        ("scatter response entry", GsCase(scatter, 0, nprng.integers(0, 256, 256), 256, 300, 0,
                                          100, nprng, tag=0xC2), pick_response(responses), 4),
        ("gather descriptor", GsCase(gather, 0, nprng.integers(0, 400, 256), 400, 300, 0, 100,
                                     nprng, tag=0xC3), pick_descriptor, 4),
        ("scatter index entry", GsCase(scatter, 1, nprng.integers(0, 160, 160), 160, 300, 0,
                                       100, nprng, tag=0xC4), pick_index, 4),
        ("scatter source entry", GsCase(scatter, 0, nprng.integers(0, 256, 256), 256, 300, 0,
                                        100, nprng, tag=0xC5), pick_source, 4),
        ("scatter descriptor", GsCase(scatter, 1, sorted_distinct(40, 200, 4), 200, 300, 0, 100,
                                      nprng, tag=0xC6), pick_descriptor, 4),
        ("scatter forwarding word", GsCase(scatter, 0, forwarding(), 80, 300, 0, 100, nprng,
                                           tag=0xC7), pick_forward, 2),
    ]

    async def body():
        await random_pool(env, 53)
        found = 0
        for number, (what, case, picker, least) in enumerate(plan):
            chan = number % env.channels
            responses.reset()
            result = await parity_case(env, chan, case, picker, least, what)
            found += 1
            dut._log.info(f"{what}: aborted with WRITTEN {result.written}")
            assert await read_global(env, ivm.G_GS_PARITY) == found
        uncorr = await read_global(env, ivm.G_ECC_UNCORR)
        assert uncorr == 0, "a parity error moved the pool's ECC_UNCORR"
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 150_000)
    env.finish()
