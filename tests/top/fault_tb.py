"""Fault tolerance of iron_vector at the top level: single-copy TMR upsets
during random command streams, two-copy upsets with a predictable wrong vote,
and upsets in the command FIFO's head register and command store rows."""
import random

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from fault_inject import FifoPayload, find_tmr_registers
from model import hsiao
from model import iv_model as ivm
from tb_env import CLOCK_PS, SETTLE, TopEnv
from top_tb import Layout, command, free_register, random_command

FAULT_TMR_BIT = 1 << 1      # FAULT_IRQ_STATUS.TMR
FAULT_UNCORR_BIT = 1 << 0   # FAULT_IRQ_STATUS.UNCORR
STATUS_LEVEL_LSB = 12        # STATUS.FIFO_LEVEL
# Units whose control state the specification puts in TMR registers (the
# gather/scatter unit and the command store among them); the campaign must
# find registers in each, and none in a unit not listed here.
TMR_UNITS = ("gen_chan", "u_cmd_store", "u_checker", "u_scheduler", "u_seq", "u_dp", "u_wq",
             "u_frontend", "u_gs")


async def mid_cycle(env):
    """Move to the middle of a clock cycle, away from the sampling of either edge."""
    await RisingEdge(env.dut.clk_i)
    await Timer(CLOCK_PS // 2, unit="ps")


async def read_global(env, offset):
    op = await env.read(ivm.global_addr(offset), check=False)
    assert op.kind == "ack", f"global register 0x{offset:02x}: {op.kind}"
    return op.data


async def random_pool(env, seed):
    nprng = np.random.default_rng(seed)
    await env.load_pool({reg: int(word) for reg, word in enumerate(
        nprng.integers(0, 1 << 63, env.nreg, dtype=np.uint64) * 2
        + nprng.integers(0, 2, env.nreg))})


def tmr_register(regs, path_suffix):
    matches = [reg for reg in regs if reg.path.endswith(path_suffix)]
    assert len(matches) == 1, f"{path_suffix}: {len(matches)} TMR registers match"
    return matches[0]


async def flip_two_copies(env, reg, bit, copies=(0, 1)):
    """Flip `bit` in two copies of `reg` mid-cycle: the vote takes the flipped
    value at once and every copy reloads it at the next edge. Returns the new
    voted value."""
    await mid_cycle(env)
    before = reg.copies()
    assert len(set(before)) == 1, f"{reg.path}: copies disagree before the upset {before}"
    expect = before[0] ^ (1 << bit)
    reg.flip(copies, bit)
    await Timer(1, unit="ps")
    assert reg.voted() == expect, f"{reg.path}: vote 0x{reg.voted():x}, flipped 0x{expect:x}"
    assert reg.mismatch() == 1, f"{reg.path}: no mismatch with two copies flipped"
    await RisingEdge(env.dut.clk_i)
    await ReadOnly()
    after = reg.copies()
    assert len(set(after)) == 1, f"{reg.path}: copies still disagree {after}"
    return expect


# ---------------------------------------------------------------------------
# Single-copy campaign during random command streams
# ---------------------------------------------------------------------------
class FlipLog:
    """Upsets injected, in all and per unit and register."""

    def __init__(self):
        self.flips = 0
        self.per_unit = {}
        self.per_reg = {}


async def tmr_flipper(env, regs, rng, state, log, gap):
    """Flip one copy of one random bit of one random TMR register, mid-cycle,
    every `gap` cycles or so; check that the vote holds, the mismatch flag
    rises, and the next edge repairs the copy."""
    dut = env.dut
    while state["running"]:
        await env.cycles(rng.randint(gap[0], gap[1]))
        if not state["running"]:
            break
        await Timer(CLOCK_PS // 2, unit="ps")
        reg = rng.choice(regs)
        bit = rng.randrange(reg.width)
        copy = rng.randrange(3)
        before = reg.copies()
        if len(set(before)) != 1:
            env.fail(f"{reg.path}: copies disagree without an upset {before}")
            break
        voted = reg.voted()
        reg.flip([copy], bit)
        log.flips += 1
        log.per_unit[reg.unit] = log.per_unit.get(reg.unit, 0) + 1
        log.per_reg[reg.path] = log.per_reg.get(reg.path, 0) + 1
        await Timer(1, unit="ps")
        if reg.voted() != voted or not reg.mismatch():
            env.fail(f"{reg.path} bit {bit} copy {copy}: vote 0x{reg.voted():x} (was "
                     f"0x{voted:x}), mismatch {reg.mismatch()}")
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        after = reg.copies()
        if len(set(after)) != 1:
            env.fail(f"{reg.path} bit {bit} copy {copy}: not repaired at the next edge {after}")


async def campaign_channel(env, rng, layout, chan, commands, state):
    """Random legal commands of every opcode (and a few rejected ones) on one
    channel, with RESUME or FLUSH after a halt and reconfiguration while idle."""
    model_ch = env.model.chan[chan]
    nreg = env.nreg
    tag = 0
    for _ in range(commands):
        await env.wait_until(lambda: len(model_ch.fifo) <= env.fifo_depth - 2 or model_ch.halted,
                             200_000, f"FIFO space on channel {chan}")
        if model_ch.halted:
            await env.wait_until(lambda: env.cycle - env.last_event[chan] > SETTLE, 100, "settle")
            await env.write(ivm.chan_addr(chan, ivm.CONTROL),
                            ivm.CONTROL_FLUSH if rng.random() < 0.3 else ivm.CONTROL_RESUME)
            state["resumes"] += 1
            continue
        if rng.random() < 0.06:
            await env.wait_until(model_ch.quiescent, 200_000, f"channel {chan} to drain")
            await env.wait_until(lambda: env.cycle - env.last_event[chan] > SETTLE, 100, "settle")
            if not model_ch.fifo and not model_ch.halted:
                await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), rng.randrange(8))
                if rng.random() < 0.3:
                    await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_CLEAR_FLAGS)
                lo, hi = layout.private(chan)
                if rng.random() < 0.5:
                    await env.set_windows(chan, (rng.randint(0, nreg // 8),
                                                 rng.randint(nreg * 25 // 32, nreg - 1)),
                                          (lo + rng.randint(0, 4), hi - rng.randint(0, 4)))
                else:
                    await env.set_windows(chan, (0, nreg - 1), (0, nreg - 1))
                state["housekeeping"] += 1
        tag = (tag + 1) & 0xFF
        if rng.random() < 0.04:
            cmd = command(ivm.OP_ADD, vd=layout.private(chan)[0], vs1=0, vs2=0, count=8, tag=tag,
                          rsvd_lo=1)
        else:
            cmd = random_command(rng, chan, tag, layout)
        if ivm.decode(cmd).opcode in (ivm.OP_GATHER, ivm.OP_SCATTER):
            state["gather/scatter"] += 1
        await env.push(chan, cmd)
        state["pushed"] += 1
        await env.cycles(rng.randint(0, 40))
    await env.wait_until(model_ch.quiescent, 400_000, f"channel {chan} to drain")
    if model_ch.halted:
        await env.wait_until(lambda: env.cycle - env.last_event[chan] > SETTLE, 100, "settle")
        await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_FLUSH)


async def campaign_window_traffic(env, rng, layout, state):
    while state["running"]:
        await env.cycles(rng.randint(5, 80))
        if env.queue:
            continue
        choice = rng.random()
        if choice < 0.4:
            # The index regions stay as loaded, so indices stay mostly in range.
            reg = free_register(env, rng, [layout.scratch, layout.scratch, layout.data] +
                                [layout.private(c) for c in range(env.channels)])
            if reg is not None:
                env.submit(True, ivm.pool_addr(reg), rng.getrandbits(64))
        elif choice < 0.8:
            env.submit(False, ivm.pool_addr(rng.randrange(env.nreg)))
        else:
            # Status of a random channel: scoreboarded when it is settled.
            chan = rng.randrange(env.channels)
            for offset in (ivm.STATUS, ivm.ERR_DETAIL, ivm.IRQ_STATUS, ivm.RETIRED):
                env.submit(False, ivm.chan_addr(chan, offset))


async def tmr_campaign(dut, seed, commands_per_channel, gap):
    env = TopEnv(dut, seed=seed)
    await env.start()
    regs = find_tmr_registers(dut)
    units = {reg.unit for reg in regs}
    missing = [unit for unit in TMR_UNITS if unit not in units]
    assert not missing, f"no TMR registers found in {missing}"
    unlisted = sorted(units - set(TMR_UNITS))
    assert not unlisted, f"TMR registers in units the campaign does not list: {unlisted}"
    dut._log.info(f"{len(regs)} TMR registers in {sorted(units)}, "
                  f"{sum(reg.width for reg in regs)} bits per copy")
    flip_rng = random.Random(seed * 1_000_003 + 17)
    log = FlipLog()
    state = {"running": True, "resumes": 0, "housekeeping": 0, "pushed": 0, "gather/scatter": 0}
    layout = Layout(env.nreg, env.channels)

    async def body():
        nprng = np.random.default_rng(seed)
        initial = {reg: int(word) for reg, word in enumerate(
            nprng.integers(0, 1 << 63, env.nreg, dtype=np.uint64) * 2
            + nprng.integers(0, 2, env.nreg))}
        initial.update(layout.index_words(nprng))
        await env.load_pool(initial)
        # The TMR fault bit is enabled so that irq_fault_o shows it.
        await env.write(ivm.global_addr(ivm.G_FAULT_IRQ_ENABLE), FAULT_TMR_BIT | FAULT_UNCORR_BIT)
        assert await read_global(env, ivm.G_TMR_MISMATCH) == 0, "TMR_MISMATCH before any upset"
        env.model.note_upset()
        side = [cocotb.start_soon(tmr_flipper(env, regs, flip_rng, state, log, gap)),
                cocotb.start_soon(campaign_window_traffic(env, env.rng, layout, state))]
        drivers = [cocotb.start_soon(campaign_channel(env, env.rng, layout, chan,
                                                      commands_per_channel, state))
                   for chan in range(env.channels)]
        for task in drivers:
            await task
        state["running"] = False
        for task in side:
            await task
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 600_000)
    tmr = await read_global(env, ivm.G_TMR_MISMATCH)
    fault = await read_global(env, ivm.G_FAULT_IRQ_STATUS)
    uncorr = await read_global(env, ivm.G_ECC_UNCORR)
    retired = sum(ch.retired for ch in env.model.chan)
    dut._log.info(f"seed {seed}: {log.flips} single-copy flips, TMR_MISMATCH {tmr & 0xFFFF_FFFF}, "
                  f"{retired} commands retired of {state['pushed']} pushed "
                  f"({state['gather/scatter']} gather/scatter), "
                  f"{state['resumes']} RESUME/FLUSH, {len(log.per_reg)} registers hit, "
                  f"per unit {dict(sorted(log.per_unit.items()))}, {env.cycle} cycles")
    assert log.flips > 0, "no upset was injected"
    assert tmr & 0xFFFF_FFFF == log.flips, f"TMR_MISMATCH {tmr & 0xFFFF_FFFF} != {log.flips} flips"
    assert fault & FAULT_TMR_BIT, f"FAULT_IRQ_STATUS 0x{fault:x}: TMR not set"
    assert not fault & FAULT_UNCORR_BIT, f"FAULT_IRQ_STATUS 0x{fault:x}: UNCORR set"
    assert uncorr == 0, f"ECC_UNCORR {uncorr} without pool upsets"
    assert int(dut.irq_fault_o.value) == 1, "irq_fault_o low with FAULT_IRQ_STATUS.TMR enabled"
    await env.write(ivm.global_addr(ivm.G_FAULT_IRQ_STATUS), FAULT_TMR_BIT)
    await env.cycles(3)
    assert int(dut.irq_fault_o.value) == 0, "irq_fault_o still high after the W1C clear"
    assert await read_global(env, ivm.G_TMR_MISMATCH) == tmr, "TMR_MISMATCH moved after the run"
    assert set(log.per_unit) >= set(TMR_UNITS), f"flips reached only {sorted(log.per_unit)}"
    assert state["gather/scatter"] > 0, "no gather or scatter in the stream"
    env.finish()


@cocotb.test()
async def test_tmr_campaign(dut):
    """Single-copy upsets in every unit's TMR registers during random streams
    on all eight channels: results, status and counters match the model, no
    command hangs, TMR_MISMATCH counts one cycle per upset."""
    await tmr_campaign(dut, seed=21, commands_per_channel=700, gap=(3, 20))


@cocotb.test()
async def test_tmr_campaign_dense(dut):
    """The campaign with an upset every three to six cycles."""
    await tmr_campaign(dut, seed=22, commands_per_channel=250, gap=(3, 6))


# ---------------------------------------------------------------------------
# Two copies of one bit: the vote takes the flipped value
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_tmr_two_copies_window_limit(dut):
    """A double upset in a write window limit narrows the window: the next
    window check uses the wrong limit (the model is told), a command beyond it
    is rejected WINDOW with nothing written, commands inside it run, and a
    software rewrite of the window repairs it. One in the lock bit locks the
    windows until reset."""
    env = TopEnv(dut, seed=31)
    await env.start()
    regs = find_tmr_registers(dut)
    chan = 2
    reg = tmr_register(regs, f"u_checker.gen_window[{chan}].u_wr_window_tmr")
    lock = tmr_register(regs, f"u_checker.gen_window[{chan}].u_lock_tmr")

    async def body():
        await random_pool(env, 31)
        await env.set_windows(chan, (0, 127), (200, 239))
        env.push_ops(chan, command(ivm.OP_ADD, vd=200, vs1=0, vs2=8, count=8 * 4, tag=1))
        await env.check_everything()
        before = await read_global(env, ivm.G_TMR_MISMATCH)
        env.model.note_upset()
        # window_t is {limit, base}: limit bit 5 is bit 13 + 5; 239 has it set.
        voted = await flip_two_copies(env, reg, ivm.REG_FIELD_BITS + 5)
        base, limit = voted & 0x1FFF, voted >> ivm.REG_FIELD_BITS
        assert (base, limit) == (200, 239 - 32), (base, limit)
        env.model.chan[chan].wr_window = (base, limit)
        await env.read(ivm.chan_addr(chan, ivm.WR_WINDOW))      # scoreboarded: the new limit
        env.push_ops(chan, command(ivm.OP_ADD, vd=limit + 1, vs1=0, vs2=8, count=8, tag=2))
        await env.wait_until(lambda: env.model.chan[chan].halted, 2_000, "WINDOW rejection")
        result = env.model.retirements[-1]
        assert (result.kind, result.err) == ("error", ivm.ERR_WINDOW), result
        await env.check_everything()                             # nothing written, halted
        await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
        await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_RESUME)
        env.push_ops(chan, command(ivm.OP_SUB, vd=limit - 3, vs1=0, vs2=8, count=8 * 4, tag=3))
        await env.check_everything()
        assert env.model.retirements[-1].kind == "done"
        # Software repairs the window; the former range works again.
        await env.set_windows(chan, (0, 127), (200, 239))
        env.push_ops(chan, command(ivm.OP_ADD, vd=230, vs1=0, vs2=8, count=8 * 8, tag=4))
        await env.check_everything(bus_pool=True)
        assert env.model.retirements[-1].kind == "done"
        after = await read_global(env, ivm.G_TMR_MISMATCH)
        assert after == before + 1, f"TMR_MISMATCH {before} -> {after} for one double upset"
        # The lock bit: a double upset locks the windows, which only reset
        # unlocks; the channel's commands still run.
        assert await flip_two_copies(env, lock, 0) == 1
        env.model.chan[chan].lock = True
        await env.read(ivm.chan_addr(chan, ivm.LOCK))              # scoreboarded: 1
        await env.write(ivm.chan_addr(chan, ivm.RD_WINDOW), 0 | 300 << 32)   # ERR_O
        env.push_ops(chan, command(ivm.OP_MUL, vd=220, vs1=0, vs2=8, count=8 * 8, tag=5))
        await env.check_everything()
        assert env.model.retirements[-1].kind == "done"
        await env.reset()
        await env.read(ivm.chan_addr(chan, ivm.LOCK))              # scoreboarded: 0
        await env.set_windows(chan, (0, 127), (200, 239))
        await env.check_everything()

    await env.guarded(body(), 30_000)
    env.finish()


def stale_entry(payload, slot):
    """(command, uncorrectable) decoded from the stored codewords of `slot`;
    a store row never written holds no command (taken as uncorrectable: the
    test only counts the entry and flushes it)."""
    words = [payload.codeword(slot, half) for half in ("lo", "hi")]
    if None in words:
        return 0, True
    data_lo, _, _, unc_lo, _ = hsiao.decode(words[0])
    data_hi, _, _, unc_hi, _ = hsiao.decode(words[1])
    return (data_hi << 64) | data_lo, bool(unc_lo or unc_hi)


@cocotb.test()
async def test_tmr_two_copies_fifo_level(dut):
    """A double upset in a halted channel's FIFO level: STATUS shows the
    flipped level (one entry more: the stale slot past the tail; one entry
    less: the last queued one is hidden), nothing starts while halted, and
    FLUSH realigns the pointers and the level so later commands run."""
    env = TopEnv(dut, seed=32)
    await env.start()
    regs = find_tmr_registers(dut)
    chan = 3
    level_reg = tmr_register(regs, f"gen_chan[{chan}].u_fifo.u_level_tmr")
    payload = FifoPayload(dut, chan, env.fifo_depth)
    model_ch = env.model.chan[chan]

    async def halt_with_two_queued(tag):
        env.push_ops(chan, command(ivm.OP_ADD, vd=300, vs1=0, vs2=8, count=8, tag=tag, rsvd_lo=1))
        env.push_ops(chan, command(ivm.OP_ADD, vd=300, vs1=0, vs2=8, count=8 * 4, tag=tag + 1))
        env.push_ops(chan, command(ivm.OP_MUL, vd=310, vs1=16, vs2=24, count=8 * 4, tag=tag + 2))
        await env.wait_until(lambda: model_ch.halted, 2_000, "the halt")
        await env.check_everything()
        assert len(model_ch.fifo) == 2 and payload.level() == 2

    async def flush_and_run(tag):
        await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
        await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_FLUSH)
        await env.check_everything()
        env.push_ops(chan, command(ivm.OP_ADD, vd=320, vs1=0, vs2=8, count=8 * 4, tag=tag))
        env.push_ops(chan, command(ivm.OP_AXPY, vd=330, vs1=16, vs2=24, count=8 * 4, scalar=3,
                                   tag=tag + 1))
        await env.check_everything(bus_pool=True)
        assert [r.tag for r in env.model.retirements[-2:]] == [tag, tag + 1]
        assert all(r.kind == "done" for r in env.model.retirements[-2:])

    async def body():
        await random_pool(env, 32)
        before = await read_global(env, ivm.G_TMR_MISMATCH)
        env.model.note_upset()
        # Level 2 -> 3: the slot past the tail becomes a third entry.
        await halt_with_two_queued(0x10)
        stale_slot = payload.slot_of(2)
        assert await flip_two_copies(env, level_reg, 0) == 3
        stale_cmd, stale_unc = stale_entry(payload, stale_slot)
        entry_type = type(model_ch.fifo[0])
        model_ch.fifo.append([stale_cmd, stale_unc] if entry_type is list
                             else entry_type(stale_cmd, stale_unc))
        await env.cycles(SETTLE)
        await env.read(ivm.chan_addr(chan, ivm.STATUS))   # scoreboarded: level 3, halted
        status = (await env.read(ivm.chan_addr(chan, ivm.STATUS), check=False)).data
        assert status >> STATUS_LEVEL_LSB & 0xF == 3 and status & 0x7 == ivm.CH_HALTED, hex(status)
        retired = model_ch.retired
        await env.cycles(100)
        assert model_ch.retired == retired and payload.level() == 3, "a halted channel moved"
        await flush_and_run(0x20)
        # Level 2 -> 0: both queued entries are hidden.
        await halt_with_two_queued(0x30)
        retired = model_ch.retired
        assert await flip_two_copies(env, level_reg, 1) == 0
        model_ch.fifo.clear()
        await env.cycles(SETTLE)
        await env.read(ivm.chan_addr(chan, ivm.STATUS))   # scoreboarded: level 0, halted
        status = (await env.read(ivm.chan_addr(chan, ivm.STATUS), check=False)).data
        assert status >> STATUS_LEVEL_LSB & 0xF == 0, hex(status)
        await env.cycles(100)
        assert model_ch.retired == retired and payload.level() == 0, "a hidden entry ran"
        await flush_and_run(0x40)
        after = await read_global(env, ivm.G_TMR_MISMATCH)
        assert after == before + 2, f"TMR_MISMATCH {before} -> {after} for two double upsets"

    await env.guarded(body(), 40_000)
    env.finish()


async def eight_channel_load(env, tag_base, regs_per_cmd=32, commands=2):
    """Two element-wise commands on every channel, each on its own region."""
    for chan in range(8):
        for number in range(commands):
            env.push_ops(chan, command(ivm.OP_ADD if number % 2 == 0 else ivm.OP_AXPY, ew16=1,
                                       vd=128 + 40 * chan, vs1=0, vs2=64, scalar=chan + 1,
                                       count=4 * regs_per_cmd, tag=tag_base + 16 * chan + number))


@cocotb.test()
async def test_tmr_two_copies_round_robin_pointers(dut):
    """Double upsets in the start and slice round-robin pointers while all
    eight channels run: only the order of starts and slices changes, every
    result still matches the model and nothing hangs."""
    env = TopEnv(dut, seed=33)
    await env.start()
    regs = find_tmr_registers(dut)
    pointers = [tmr_register(regs, "u_scheduler.u_slice_ptr"),
                tmr_register(regs, "u_scheduler.u_start_ptr")]
    rng = random.Random(33)

    async def body():
        await random_pool(env, 33)
        before = await read_global(env, ivm.G_TMR_MISMATCH)
        env.model.note_upset()
        flips = 0
        for round_number in range(3):
            await eight_channel_load(env, 0x80 * (round_number % 2))
            await env.drain()
            for _ in range(6):
                await env.cycles(rng.randint(20, 120))
                reg = rng.choice(pointers)
                await flip_two_copies(env, reg, rng.randrange(reg.width))
                flips += 1
            await env.check_everything(bus_pool=round_number == 2)
        after = await read_global(env, ivm.G_TMR_MISMATCH)
        assert after == before + flips, f"TMR_MISMATCH {before} -> {after} for {flips} upsets"
        assert all(r.kind == "done" for r in env.model.retirements)

    await env.guarded(body(), 60_000)
    env.finish()


@cocotb.test()
async def test_tmr_two_copies_slice_counter(dut):
    """A double upset in the sequencer's slice step counter cuts a slice short
    or stretches it by half a slice; the engine gets back to whole slices at
    the next slice end on its own (no watchdog, no software action) and every
    result matches the model."""
    env = TopEnv(dut, seed=34)
    await env.start()
    regs = find_tmr_registers(dut)
    counter = tmr_register(regs, "u_seq.u_slice_cnt")
    rng = random.Random(34)

    async def body():
        await random_pool(env, 34)
        before = await read_global(env, ivm.G_TMR_MISMATCH)
        env.model.note_upset()
        flips = 0
        for round_number in range(3):
            await eight_channel_load(env, 0x40 * round_number, regs_per_cmd=24)
            await env.drain()
            for _ in range(6):
                await env.cycles(rng.randint(10, 90))
                await flip_two_copies(env, counter, counter.width - 1 - rng.randrange(2))
                flips += 1
            await env.check_everything(bus_pool=round_number == 2)
        after = await read_global(env, ivm.G_TMR_MISMATCH)
        assert after == before + flips, f"TMR_MISMATCH {before} -> {after} for {flips} upsets"
        assert all(r.kind == "done" for r in env.model.retirements)

    await env.guarded(body(), 60_000)
    env.finish()


SRC_CMD_BIT = 5            # src_e order: init, fix, scrub, write queue, bus, command, ...


@cocotb.test()
async def test_tmr_two_copies_credit_count(dut):
    """A double upset that empties the sequencer's write-queue credit count
    on an idle engine: the credits are conserved, not refreshed, so no step
    can ever take one. Commands on two channels start and then issue no read
    (every channel stops, not only one); only reset recovers, after which
    commands run again."""
    env = TopEnv(dut, seed=35)
    await env.start()
    regs = find_tmr_registers(dut)
    credit = tmr_register(regs, "u_seq.u_credit")
    reads = {"count": 0}

    def count_reads(cycle):
        reads["count"] += int(dut.arb_src_grant.value) >> SRC_CMD_BIT & 1

    async def body():
        await random_pool(env, 35)
        env.model.note_upset()
        assert credit.voted() == 8, f"idle credit count {credit.voted()}"
        assert await flip_two_copies(env, credit, 3) == 0
        env.cycle_hooks.append(count_reads)
        for chan in (0, 4):
            env.push_ops(chan, command(ivm.OP_ADD, vd=200 + 20 * chan, vs1=0, vs2=8, count=8 * 4,
                                       tag=chan))
        await env.drain()
        await env.wait_until(lambda: all(env.model.chan[c].head_started for c in (0, 4)), 200,
                             "both commands to start")
        await env.cycles(3_000)
        assert reads["count"] == 0, f"{reads['count']} command reads without a credit"
        assert all(env.model.chan[c].retired == 0 for c in (0, 4)), "a command retired"
        env.cycle_hooks.remove(count_reads)
        await env.reset()
        await random_pool(env, 36)
        for chan in (0, 4):
            env.push_ops(chan, command(ivm.OP_ADD, vd=200 + 20 * chan, vs1=0, vs2=8, count=8 * 4,
                                       tag=0x10 + chan))
        await env.check_everything(bus_pool=True)
        assert [r.kind for r in env.model.retirements] == ["done", "done"]

    await env.guarded(body(), 20_000)
    env.finish()


# ---------------------------------------------------------------------------
# Command FIFO payload upsets
# ---------------------------------------------------------------------------
async def halt_with_queue(env, chan, goods, tag_base):
    """A rejected command, then `goods` good ones queued behind it on a halted
    channel. Returns the good commands."""
    model_ch = env.model.chan[chan]
    env.push_ops(chan, command(ivm.OP_ADD, vd=600, count=8, tag=tag_base))
    queued = []
    for number in range(goods):
        cmd = command(ivm.OP_ADD if number % 2 else ivm.OP_DOT, ew16=number % 2,
                      vd=400 + 8 * number, vs1=8 * number, vs2=64 + 8 * number,
                      count=(4 if number % 2 else 8) * 8 - number, tag=tag_base + 1 + number)
        env.push_ops(chan, cmd)
        queued.append(cmd)
    await env.wait_until(lambda: model_ch.halted, 2_000, "the rejection")
    await env.drain()
    await env.wait_until(lambda: env.cycle - env.last_event[chan] > SETTLE, 100, "settle")
    assert len(model_ch.fifo) == goods
    return queued


@cocotb.test()
async def test_fifo_single_bit_upsets(dut):
    """Single-bit upsets in queued FIFO entries behind the head, in their
    command store rows (data and check bits, low and high halves, one entry
    with both halves hit), stay there until the entry reaches the head, are
    corrected on the way into the head register, execute as pushed and count
    once each in FIFO_CORR; an upset in the waiting head register itself is
    corrected in place at once."""
    env = TopEnv(dut, seed=41)
    await env.start()
    chan = 5
    payload = FifoPayload(dut, chan, env.fifo_depth)
    rng = random.Random(41)

    async def body():
        await random_pool(env, 41)
        assert await read_global(env, ivm.G_FIFO_CORR) == 0
        total = 0
        for round_number in range(3):
            await halt_with_queue(env, chan, env.fifo_depth, 0x10 + 0x10 * round_number)
            await mid_cycle(env)
            planted = {}
            head_half = rng.choice(("lo", "hi"))
            payload.flip(payload.HEAD, head_half, [rng.randrange(hsiao.CODE_BITS)])
            env.model.fifo_correctable(chan, 0)
            total += 1
            for position in range(1, env.fifo_depth):
                slot = payload.slot_of(position)
                if position == env.fifo_depth - 1:
                    halves = ("lo", "hi")
                else:
                    halves = (rng.choice(("lo", "hi")),)
                for half in halves:
                    bit = rng.randrange(hsiao.CODE_BITS)
                    payload.flip(slot, half, [bit])
                    planted[(slot, half)] = bit
                env.model.fifo_correctable(chan, position)
                total += 1
            await env.cycles(SETTLE)
            assert hsiao.syndrome(payload.codeword(payload.HEAD, head_half)) == 0, \
                f"head register {head_half} half not written back"
            # Nothing repairs an entry behind the head.
            for (slot, half), bit in planted.items():
                assert hsiao.syndrome(payload.codeword(slot, half)) != 0, \
                    f"slot {slot} {half} bit {bit} changed before reaching the head"
            await env.check_everything()
            await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
            await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_RESUME)
            await env.check_everything(bus_pool=round_number == 2)
            tail = env.model.retirements[-env.fifo_depth:]
            assert all(r.kind == "done" for r in tail), tail
            # An entry is corrected on its way into the head register; its
            # store rows are not read again and keep the upset until a push
            # reuses them.
            for (slot, half), bit in planted.items():
                assert hsiao.syndrome(payload.codeword(slot, half)) != 0, \
                    f"slot {slot} {half} bit {bit} rewritten after its entry left"
            corr = await read_global(env, ivm.G_FIFO_CORR)
            assert corr == total, f"FIFO_CORR {corr}, {total} entries corrected"
        uncorr = await read_global(env, ivm.G_ECC_UNCORR)
        corr = await read_global(env, ivm.G_ECC_CORR)
        assert (uncorr, corr & 0xFFFF_FFFF) == (0, 0), "FIFO upsets moved the pool ECC counters"

    await env.guarded(body(), 40_000)
    env.finish()


@cocotb.test()
async def test_fifo_double_bit_upsets(dut):
    """A double-bit upset in one half of a queued entry (in its command store
    rows) or of the head register: when it reaches the head it is rejected
    CMD_ECC with nothing written and the channel halts; RESUME runs the
    entries behind it, FLUSH drops them, and the channel works again."""
    env = TopEnv(dut, seed=42)
    await env.start()
    chan = 6
    payload = FifoPayload(dut, chan, env.fifo_depth)
    model_ch = env.model.chan[chan]

    async def resume(action):
        await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
        await env.write(ivm.chan_addr(chan, ivm.CONTROL), action)

    async def body():
        await random_pool(env, 42)
        # Behind the head, low half (bits in vd_head and vs1_head, not the tag):
        # the head runs, the damaged entry is rejected, RESUME runs the rest.
        await halt_with_queue(env, chan, 3, 0x20)
        await mid_cycle(env)
        payload.flip(payload.slot_of(1), "lo", [9, 30])
        env.model.fifo_ecc_error(chan, 1)
        await resume(ivm.CONTROL_RESUME)
        await env.wait_until(lambda: model_ch.halted, 5_000, "CMD_ECC rejection")
        result = env.model.retirements[-1]
        assert (result.err, result.tag, result.written) == (ivm.ERR_CMD_ECC, 0x22, 0), result
        await env.check_everything()          # ERR_DETAIL, halted, vd untouched
        assert int(dut.irq_o.value) >> chan & 1, "ERROR IRQ not raised"
        await resume(ivm.CONTROL_RESUME)
        await env.check_everything()
        assert env.model.retirements[-1].kind == "done" and not model_ch.fifo
        # Head after a halt, high half (count and scalar): FLUSH drops the rest.
        await halt_with_queue(env, chan, 3, 0x30)
        await mid_cycle(env)
        payload.flip(payload.slot_of(0), "hi", [2, 40])
        env.model.fifo_ecc_error(chan, 0)
        await resume(ivm.CONTROL_RESUME)
        await env.wait_until(lambda: env.model.retirements[-1].tag == 0x31, 5_000, "rejection")
        assert env.model.retirements[-1].err == ivm.ERR_CMD_ECC
        await env.check_everything()
        await resume(ivm.CONTROL_FLUSH)
        await env.check_everything()
        assert not model_ch.fifo
        env.push_ops(chan, command(ivm.OP_ADD, vd=450, vs1=0, vs2=8, count=64, tag=0x3F))
        await env.check_everything(bus_pool=True)
        assert env.model.retirements[-1].kind == "done"
        uncorr = await read_global(env, ivm.G_ECC_UNCORR)
        assert uncorr == 0, "a FIFO entry moved the pool's ECC_UNCORR"
        assert await read_global(env, ivm.G_FIFO_CORR) == 0, "an uncorrectable entry counted"

    await env.guarded(body(), 40_000)
    env.finish()
