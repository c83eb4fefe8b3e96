"""cocotb tests of sram_edac against sram_edac_model and the asynchronous SRAM
model: register map, random traffic, upsets under each policy, scrubbing
under load, protection, diagnostics, bank switching, timing sweep with the
performance figures, reset in operation, the turnarounds after a read cut by
reset, and random initial state."""
import random
from bisect import bisect_left, bisect_right

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import NextTimeStep, ReadOnly, RisingEdge, Timer, ValueChange

import sram_edac_model as sem
from edac_env import CLOCK_PS, EdacEnv, WbOp, record_target

# Timing sweep (SETUP, RDWAIT, WRWIDTH, HOLD, TA_RW, TA_BANK): the minimum, and
# settings inside 2 HOLD + WRWIDTH + TA_RW <= 5 + RDWAIT, where the
# partial-write target holds; the last two lie outside and are only reported.
SWEEP = [
    (1, 0, 1, 0, 0, 0),
    (2, 1, 1, 1, 0, 1),
    (1, 2, 2, 0, 1, 0),
    (3, 0, 1, 1, 1, 2),
    (2, 3, 3, 1, 1, 1),
    (1, 5, 4, 2, 2, 3),
    (4, 7, 5, 2, 3, 7),
    (7, 15, 7, 3, 3, 5),
    (1, 0, 4, 1, 1, 0),
    (7, 15, 15, 7, 7, 7),
]


def timing(values):
    return dict(zip(("setup", "rdwait", "wrwidth", "hold", "ta_rw", "ta_bank"), values))


MIN = timing(SWEEP[0])


def rng_for(number):
    """The test's traffic generator: its own stream, varied by the cocotb seed
    (one per parameter set)."""
    return random.Random(number * 1000 + cocotb.RANDOM_SEED)


async def new_env(dut, seed=1):
    env = EdacEnv(dut, seed)
    await env.start()
    return env


def pool(env, per_bank=24, first=64):
    """Words for random traffic: spread over every bank and, for folded
    banks, over many upper-address blocks."""
    rng = rng_for(7)
    words = []
    for bank in range(env.banks):
        for index in rng.sample(range(first, 1 << env.phys_w), per_bank):
            words.append(env.word(bank, index))
    return words


def unmapped(env, rng):
    return rng.randrange(env.banks, 4) << env.addr_w | rng.getrandbits(env.addr_w)


SAFE_REG_READS = [sem.ID, sem.PARAMS, sem.CTRL, sem.TIMING, sem.SCRUB_INTERVAL, sem.SCRUB_START,
                  sem.SCRUB_END, sem.SCRUB_STATUS, sem.SCRUB_PASSES, sem.IRQ_ENABLE,
                  sem.DIAG_XOR_DATA, sem.DIAG_XOR_CB, sem.DIAG_CB_OVR, sem.WP_CTRL,
                  sem.WP0_START, sem.WP0_END, sem.WP1_START, sem.WP1_END, sem.TMR_MISMATCH,
                  sem.LOG_CLEAR]


def safe_reg_op(env, rng):
    """A register access whose answer does not depend on memory events in
    flight, issued while the memory port is busy."""
    model = env.model
    choice = rng.random()
    if choice < 0.5:
        reads = SAFE_REG_READS
        if model.scrub_enabled:
            reads = [r for r in reads if r not in (sem.SCRUB_STATUS, sem.SCRUB_PASSES)]
        if env.tmr_flipping:
            reads = [r for r in reads if r != sem.TMR_MISMATCH]
        env.submit("reg", False, rng.choice(reads))
    elif choice < 0.6:
        env.submit("reg", rng.random() < 0.5, rng.choice([0x7C, 0x80, 0xFC, 0x01, 0x06, 0x0B]),
                   rng.getrandbits(32))
    elif choice < 0.7:
        env.submit("reg", rng.random() < 0.5, rng.choice(SAFE_REG_READS), rng.getrandbits(32),
                   sel=rng.choice([0x0, 0x1, 0x3, 0x7, 0xE, 0x8]))
    elif choice < 0.8:
        env.submit("reg", True, rng.choice([sem.ID, sem.PARAMS, sem.ERR_COUNT, sem.WP_LOG,
                                            sem.DIAG_LAST_CB, sem.TMR_MISMATCH]),
                   rng.getrandbits(32))
    elif choice < 0.9 and not model.scrub_enabled:
        env.submit("reg", True, sem.SCRUB_INTERVAL, rng.choice([0, 15, 16, 100, 0xFFFF,
                                                                rng.getrandbits(32)]))
    elif not (model.xor_arm or model.ovr_arm or env.diag_armed):
        env.submit("reg", True, rng.choice([sem.DIAG_XOR_DATA, sem.DIAG_XOR_CB, sem.DIAG_CB_OVR]),
                   rng.getrandbits(32))
    else:
        env.submit("reg", True, sem.IRQ_ENABLE, rng.getrandbits(3))


def random_burst(env, rng, words, count, reads=0.35, full=0.3, partial=0.2, odd=0.15,
                 gaps=0.3, reg_traffic=0.2):
    """Submit `count` random memory requests over `words` (all written before)."""
    for _ in range(count):
        gap = rng.randint(1, 4) if rng.random() < gaps else 0
        adr = rng.choice(words)
        pick = rng.random() * (reads + full + partial + odd)
        if pick < reads:
            sel = 0xF if rng.random() < 0.8 else rng.getrandbits(4)
            env.submit("mem", False, adr, 0, sel, gap)
        elif pick < reads + full:
            env.submit("mem", True, adr, rng.getrandbits(32), 0xF, gap)
        elif pick < reads + full + partial:
            env.submit("mem", True, adr, rng.getrandbits(32), rng.randint(1, 14), gap)
        elif rng.random() < 0.4 or env.banks == 4:
            env.submit("mem", True, adr, rng.getrandbits(32), 0, gap)
        else:
            env.submit("mem", rng.random() < 0.5, unmapped(env, rng), rng.getrandbits(32),
                       rng.getrandbits(4), gap)
        if rng.random() < reg_traffic:
            safe_reg_op(env, rng)


def plant(env, rng, words, count, bits=1, clean_only=True):
    """Flip `bits` random stored bits of `count` words."""
    candidates = [w for w in words if not clean_only or sem.syndrome(env.model.mem[w]) == 0]
    chosen = rng.sample(candidates, min(count, len(candidates)))
    for adr in chosen:
        mask = 0
        for bit in rng.sample(range(39), bits):
            mask |= 1 << bit
        env.flip(adr, mask)
    return chosen


async def random_config(env, rng, allow_timing=False):
    """Configuration changes between bursts, with the memory port idle."""
    if rng.random() < 0.5:
        env.submit("reg", True, sem.CTRL, rng.getrandbits(2) | rng.getrandbits(29) << 3)
    if rng.random() < 0.3:
        env.submit("reg", True, sem.IRQ_ENABLE, rng.getrandbits(32))
    if rng.random() < 0.3:
        env.submit("reg", True, sem.IRQ_STATUS, rng.getrandbits(3))
    if rng.random() < 0.2:
        env.submit("reg", True, sem.LOG_CLEAR, rng.getrandbits(32))
    if rng.random() < 0.4:
        top = (env.banks << env.addr_w) - 1
        for offset in (sem.WP0_START, sem.WP0_END, sem.WP1_START, sem.WP1_END):
            env.submit("reg", True, offset, rng.randint(0, top))
        env.submit("reg", True, sem.WP_CTRL, rng.getrandbits(2))
    if rng.random() < 0.3:
        env.submit("reg", True, sem.DIAG_XOR_DATA, 1 << rng.randrange(32) if rng.random() < 0.7
                   else 0)
        env.submit("reg", True, sem.DIAG_XOR_CB, 1 << rng.randrange(7) if rng.random() < 0.3
                   else 0)
        env.submit("reg", True, sem.DIAG_CB_OVR, rng.getrandbits(7))
        env.submit("reg", True, sem.DIAG_CTRL, rng.choice([1, 2, 3, 0]))
    await env.drain()
    if allow_timing and rng.random() < 0.5:
        await env.set_timing(timing((rng.randint(1, 3), rng.randint(0, 3), rng.randint(1, 4),
                                     rng.randint(0, 2), rng.randint(0, 2), rng.randint(0, 3))))


# -- random initial state (first: no test has written the SRAM yet) -----------------

@cocotb.test()
async def test_random_initial_state(dut):
    """From random flop values and random SRAM contents: reset values, then
    reads of never-written words (power-up contents, read through the
    backdoor into the model) under both UNCORR_ERR settings."""
    env = await new_env(dut)
    top = 1 << env.phys_w
    words = [env.word(bank, top - 64 + i) for bank in range(env.banks) for i in range(24)]

    async def body():
        await env.check_registers()
        await env.set_timing(MIN)
        for adr in words:
            env.claim(adr)
            env.model.mem[adr] = env.backdoor_read(adr)
        for ctrl in (0x3, 0x0):
            await env.reg_write(sem.CTRL, ctrl)
            for adr in words:
                env.submit("mem", False, adr)
            await env.checkpoint()
        sample = ", ".join(f"{env.backdoor_read(a):010x}" for a in words[:4])
        assert env.model.uncorr_cnt > 0, f"random contents gave no uncorrectable word ({sample})"

    await env.guarded(body(), 20_000)


# -- register map ------------------------------------------------------------------

@cocotb.test()
async def test_register_map(dut):
    """Reset value of every register, read-only and W1C behaviour, reserved
    bits, every ERR_O case of the register port and of the memory port."""
    env = await new_env(dut)
    rng = rng_for(11)

    async def body():
        await env.check_registers()
        # Every register written with random values (ERR or ACK per the model),
        # then everything read back.
        for offset in list(sem.REG_NAMES) * 3:
            value = rng.getrandbits(32)
            if offset == sem.CTRL:
                value &= ~4            # the scrubber stays off: the SRAM is not written
            env.submit("reg", True, offset, value)
        await env.drain()
        await env.check_registers()
        # Field ranges
        for offset, value in ((sem.TIMING, 0x777FF0), (sem.TIMING, 0x7770F7), (sem.TIMING, 0),
                              (sem.TIMING, 0x0000111), (sem.TIMING, 0xFF888FFF),
                              (sem.SCRUB_INTERVAL, 15), (sem.SCRUB_INTERVAL, 0),
                              (sem.SCRUB_INTERVAL, 16), (sem.SCRUB_INTERVAL, 0x1_000F),
                              (sem.SCRUB_INTERVAL, 0xFFFF)):
            env.submit("reg", True, offset, value)
        top = env.banks << env.addr_w
        for offset in (sem.SCRUB_START, sem.SCRUB_END):
            for value in (0, top - 1, top, (4 << env.addr_w) - 1, 0xFFFF_FFFF):
                env.submit("reg", True, offset, value)
        # Unmapped, misaligned and partial-SEL accesses
        for offset in (0x7C, 0x80, 0xC0, 0xFC, 0x01, 0x02, 0x43, 0x79):
            env.submit("reg", False, offset)
            env.submit("reg", True, offset, rng.getrandbits(32))
        for sel in (0x0, 0x1, 0x3, 0x7, 0xE, 0xC):
            env.submit("reg", False, sem.CTRL, sel=sel)
            env.submit("reg", True, sem.IRQ_ENABLE, 0x5, sel=sel)
        # W1C and LOG_CLEAR reads 0
        env.submit("reg", True, sem.IRQ_STATUS, 0x7)
        env.submit("reg", False, sem.LOG_CLEAR)
        # A write followed by a read in the next cycle returns the new value.
        env.submit("reg", True, sem.DIAG_XOR_DATA, 0x1234_5678)
        env.submit("reg", False, sem.DIAG_XOR_DATA)
        await env.drain()
        await env.check_registers()
        # Memory port: unmapped banks answer ERR for every request kind.
        if env.banks < 4:
            for _ in range(24):
                env.submit("mem", rng.random() < 0.5, unmapped(env, rng), rng.getrandbits(32),
                           rng.getrandbits(4))
        # Writes of SEL 0 are ACKed and write nothing.
        writes = int(env.dut.chk_pin_writes_o.value)
        for _ in range(6):
            env.submit("mem", True, env.word(0, rng.randrange(64, 128)), rng.getrandbits(32), 0)
        await env.quiesce()
        if int(env.dut.chk_pin_writes_o.value) != writes:
            env.fail("refused or SEL = 0 writes reached the pins")
        await env.check_registers()
        env.check_protocol()

    await env.guarded(body(), 20_000)


# -- random traffic -------------------------------------------------------------------

@cocotb.test()
async def test_random_traffic(dut):
    """Reads, full and partial writes, refused requests, configuration
    changes between bursts, register traffic during bursts; every response,
    register, interrupt and SRAM word against the model."""
    env = await new_env(dut)
    rng = rng_for(21)
    words = pool(env)

    async def body():
        await env.set_timing(MIN)
        await env.fill(words, rng)
        for burst in range(16):
            if burst >= 8 and burst % 2:
                half = rng.randint(10, 70)
                random_burst(env, rng, words, half)
                await env.cycles(rng.randint(0, 30))
                env.change_timing_in_flight(timing((
                    rng.randint(1, 3), rng.randint(0, 3), rng.randint(1, 4), rng.randint(0, 2),
                    rng.randint(0, 2), rng.randint(0, 3))))
                random_burst(env, rng, words, 80 - half)
                await env.quiesce()
                await env.set_timing(env.model.timing)
            else:
                random_burst(env, rng, words, 80)
            if burst % 2:
                plant(env, rng, words, 3)
            await env.checkpoint()
            await random_config(env, rng, allow_timing=burst >= 8)
        await env.checkpoint()

    await env.guarded(body(), 300_000)


@cocotb.test()
async def test_single_bit_upsets(dut):
    """Random single-bit upsets of data and check bits: every one corrected,
    counted, logged (bus read or RMW) and, with WB_EN, written back."""
    env = await new_env(dut)
    rng = rng_for(31)
    words = pool(env, per_bank=32)

    async def body():
        await env.set_timing(MIN)
        await env.fill(words, rng)
        for round_ in range(8):
            if round_ == 6:
                await env.reg_write(sem.CTRL, 0x2)        # WB_EN off: counted, not written back
            upset = plant(env, rng, words, 10)
            for adr in upset:
                if rng.random() < 0.7:
                    env.submit("mem", False, adr)
                else:
                    env.submit("mem", True, adr, rng.getrandbits(32), rng.randint(1, 14))
            random_burst(env, rng, words, 20, reg_traffic=0.1)
            await env.checkpoint()
        assert env.model.corr_cnt > 40, "too few corrections exercised"

    await env.guarded(body(), 100_000)


@cocotb.test()
async def test_double_bit_upsets(dut):
    """Double-bit upsets read and partially written under each policy
    (UNCORR_ERR, WB_EN): ERR or raw data, nothing written, counted, logged,
    IRQ_STATUS.UNCORR and irq_uncorr_o."""
    env = await new_env(dut)
    rng = rng_for(41)
    words = pool(env, per_bank=16)

    async def body():
        await env.set_timing(MIN)
        await env.fill(words, rng)
        for ctrl in (0x3, 0x1, 0x2, 0x0):
            await env.reg_write(sem.CTRL, ctrl)
            await env.reg_write(sem.IRQ_STATUS, 0x7)
            doubles = plant(env, rng, words, 5, bits=2)
            singles = plant(env, rng, words, 3, bits=1)
            for adr in doubles + singles:
                env.submit("mem", False, adr, sel=rng.choice([0xF, 0x1, 0x0]))
                env.submit("mem", True, adr, rng.getrandbits(32), rng.randint(1, 14))
                env.submit("mem", False, adr)
            await env.checkpoint()
            # Words still uncorrectable are rewritten whole (clean again).
            for adr in words:
                if sem.decode(env.model.mem[adr])[0] != sem.CLEAN:
                    env.submit("mem", True, adr, rng.getrandbits(32))
            await env.checkpoint()
        assert env.model.uncorr_cnt >= 40

    await env.guarded(body(), 60_000)


@cocotb.test()
async def test_counter_saturation(dut):
    """CORR, UNCORR and WP_LOG counters saturate at 0xFFFF and set
    LOG_STATUS.3 (counters preloaded through the hierarchy)."""
    env = await new_env(dut)
    rng = rng_for(51)
    words = pool(env, per_bank=4)
    regs = env.dut.u_dut.u_regs

    async def body():
        await env.set_timing(MIN)
        await env.fill(words, rng)
        regs.corr_cnt_q.value = 0xFFFD
        regs.uncorr_cnt_q.value = 0xFFFE
        regs.wp_cnt_q.value = 0xFFFD
        env.model.corr_cnt, env.model.uncorr_cnt, env.model.wp_log = 0xFFFD, 0xFFFE, 0xFFFD
        await env.check_registers([sem.ERR_COUNT, sem.WP_LOG, sem.LOG_STATUS])
        await env.reg_write(sem.WP0_START, words[0])
        await env.reg_write(sem.WP0_END, words[0])
        await env.reg_write(sem.WP_CTRL, 1)
        for _ in range(3):
            plant(env, rng, words[1:], 1, bits=1)
            env.submit("mem", False, words[1])
            for adr in words[1:]:
                env.submit("mem", False, adr)
            await env.quiesce()
            await env.check_registers([sem.ERR_COUNT, sem.LOG_STATUS])
            env.submit("mem", True, words[0], 1)
            await env.quiesce()
            await env.check_registers([sem.WP_LOG, sem.LOG_STATUS])
        for adr in words[2:]:
            env.flip(adr, 3)
            env.submit("mem", False, adr)
        await env.checkpoint()
        assert env.model.corr_cnt == 0xFFFF and env.model.uncorr_cnt == 0xFFFF
        await env.reg_write(sem.LOG_CLEAR, 1)
        await env.checkpoint()

    await env.guarded(body(), 20_000)


# -- scrubber --------------------------------------------------------------------------

class ScrubMonitor:
    """Watches the pins for read strobes inside the scrub range (the bus
    traffic stays outside it), the start (first setup cycle) and end of each
    scrub operation, and the cycles in which the sequencer takes a due read
    (``seq_scrub_grant``, an interface of the specification's unit table)."""

    def __init__(self, env, first, last):
        self.env = env
        self.first = first
        self.last = last
        self.reads = []          # (strobe cycle, address, status expected by the model)
        self.starts = []
        self.grants = []
        self.ends = []
        self.order_errors = []
        self.prev_oe = 1
        self.prev_we = 1
        self.last_strobe = None
        self.pending_end = None

    def address(self):
        u = self.env.dut.u_dut
        ce_n = int(u.sram_ce_n_o.value)
        bank = next((b for b in range(self.env.banks) if not ce_n >> b & 1), 0)
        return bank << self.env.addr_w | int(u.sram_addr_o.value)

    def __call__(self, cycle):
        u = self.env.dut.u_dut
        oe = int(u.sram_oe_n_o.value)
        we = int(u.sram_we_n_o.value)
        hold = self.env.timing["hold"]
        if int(u.seq_scrub_grant.value):
            self.grants.append(cycle)
        if not oe and self.prev_oe:
            adr = self.address()
            if self.first <= adr <= self.last:
                expected, status = self.env.model.scrub_read(adr)
                if expected != adr:
                    self.order_errors.append((cycle, adr, expected))
                self.reads.append((cycle, adr, status))
                self.starts.append(cycle - self.env.timing["setup"])
                self.last_strobe = adr
        if oe and not self.prev_oe and self.last_strobe is not None:
            status = self.reads[-1][2]
            if status == sem.CORR and self.env.model.wb_en:
                self.pending_end = self.last_strobe
            else:
                self.ends.append(cycle - 1 + hold + 1)
                self.last_strobe = None
        if we and not self.prev_we and self.pending_end is not None:
            if self.address() == self.pending_end or hold == 0:
                self.ends.append(cycle - 1 + hold)
                self.pending_end = None
                self.last_strobe = None
        self.prev_oe = oe
        self.prev_we = we


def first_due(enable, interval):
    """Cycle in which the first scrub read falls due after the CTRL write
    `enable` set SCRUB_EN: the scrubber acts on it from its ACK cycle, and
    that is the first of the SCRUB_INTERVAL cycles counted (an idle
    controller then starts the read two cycles later)."""
    return enable.resp_cycle + interval - 1


def scrub_start_delays(monitor, due0, interval):
    """Cycles from falling due to the start of each scrub read seen. Reads
    fall due every `interval` cycles from `due0`; one that falls due while
    the previous one is still pending (not yet taken) is merged into it, so
    a read serves the first due time at or after the previous one was taken."""
    delays = []
    for k, start in enumerate(monitor.starts):
        due = due0
        if k:
            due += max(0, -(-(monitor.grants[k - 1] - due0) // interval)) * interval
        delays.append(start - due)
    return delays


async def end_scrub(env):
    """Stop scrubbing with no read pending at any interval: SCRUB_INTERVAL
    goes to its maximum first, so that no read falls due again and the one
    pending starts (within W) and reaches its strobe, then SCRUB_EN clears."""
    figures = sem.timing_figures(env.timing)
    raised = await env.reg_write(sem.SCRUB_INTERVAL, 0xFFFF)
    await env.cycles(figures["w"] + env.timing["setup"] + 4)
    await env.reg_write(sem.CTRL, env.model.ctrl & 3)
    return raised.resp_cycle


async def stop_scrub(env, monitor):
    """Clear SCRUB_EN just after a scrub read has started, so that no read is
    pending (the specification leaves a read pending at the disable open)."""
    seen = len(monitor.reads)
    for _ in range(4 * env.model.scrub_interval + 200):
        if len(monitor.reads) > seen:
            break
        await RisingEdge(env.dut.clk_i)
    else:
        raise AssertionError("no scrub read to stop after")
    await env.reg_write(sem.CTRL, env.model.ctrl & 3)


@cocotb.test()
async def test_scrub_under_load(dut):
    """64 words scrubbed every 32 cycles at the minimum timing under full bus
    load elsewhere: single upsets corrected, counted and written back, doubles
    counted; every read within W of falling due and the range within the
    bound; passes, status, and a range change taking effect at the wrap."""
    env = await new_env(dut)
    rng = rng_for(61)
    count, interval = 64, 32
    first = env.word(0, 0)
    last = first + count - 1
    scrub_words = list(range(first, last + 1))
    if env.banks > 1:
        load_words = [env.word(b, i) for b in range(1, env.banks)
                      for i in rng.sample(range(256, 1 << env.phys_w), 16)]
    else:
        load_words = [env.word(0, i) for i in rng.sample(range(256, 1 << env.phys_w), 24)]
    figures = sem.timing_figures(MIN)

    async def body():
        await env.set_timing(MIN)
        await env.fill(scrub_words + load_words, rng)
        await env.reg_write(sem.SCRUB_INTERVAL, interval)
        await env.reg_write(sem.SCRUB_START, first)
        await env.reg_write(sem.SCRUB_END, last)
        singles = plant(env, rng, scrub_words, 14, bits=1)
        doubles = plant(env, rng, [w for w in scrub_words if w not in singles], 2, bits=2)
        monitor = ScrubMonitor(env, first, last)
        env.cycle_hooks.append(monitor)
        env.check_immediate = True
        enable = await env.reg_write(sem.CTRL, 0x7)
        due0 = first_due(enable, interval)
        new_end = first + 40
        changed = False
        status_checked = False
        while len(monitor.reads) < count + 41 + 3:
            if len(env.mem.queue) < 8:
                random_burst(env, rng, load_words, 8, gaps=0.0, odd=0.1, reg_traffic=0.0)
            if len(monitor.reads) == 10 and not status_checked:
                await RisingEdge(env.dut.clk_i)
                await env.reg_read(sem.SCRUB_STATUS)
                status_checked = True
            if len(monitor.reads) == 20 and not changed:
                await env.reg_write(sem.SCRUB_END, new_end)
                changed = True
            await RisingEdge(env.dut.clk_i)
            if env.cycle - due0 > 40 * interval * count:
                raise AssertionError("scrubber stalled")
        # Stop right after a read was served (none pending), drain the load.
        await env.reg_write(sem.CTRL, 0x3)
        env.submit("reg", False, sem.SCRUB_STATUS)
        await env.quiesce()
        env.cycle_hooks.remove(monitor)
        assert not monitor.order_errors, f"scrub order (cycle, got, expected): " \
            f"{monitor.order_errors[:4]}"
        # Every read within W of falling due; the first pass within its bound.
        delays = scrub_start_delays(monitor, due0, interval)
        late = [(k, delay) for k, delay in enumerate(delays) if delay > figures["w"]]
        elapsed = monitor.ends[count - 1] - due0 + 1
        bound = (count - 1) * interval + figures["w"] + figures["t_scrub"]
        worst = max(delays)
        record_target(f"sram_edac {env.params_text()} scrub N={count} interval={interval} min "
                      f"timing, full bus load: range scrubbed in {elapsed} cycles (bound {bound}); "
                      f"latest read start {worst} cycles after due (W {figures['w']})")
        assert not late, f"scrub reads started later than W = {figures['w']} after due: {late[:5]}"
        assert elapsed <= bound, f"range of {count} words scrubbed in {elapsed} > {bound} cycles"
        for adr in singles:
            if sem.syndrome(env.model.mem[adr]) != 0:
                raise AssertionError(f"0x{adr:x} not corrected by the scrubber")
        await env.check_registers()
        env.check_memory()
        env.check_protocol()
        assert env.model.scrub_passes >= 2

    await env.guarded(body(), 30 * 64 * 32)


@cocotb.test()
async def test_scrub_policies(dut):
    """Scrubbing without write-back and with UNCORR_ERR off: singles counted
    every pass and left in the SRAM, doubles counted, nothing written; a
    range across a bank boundary; SCRUB_START above SCRUB_END reads
    SCRUB_START only; the range follows the registers while disabled."""
    env = await new_env(dut)
    rng = rng_for(65)
    last_bank = env.banks - 1
    # The last 6 words of the last bank but one and the first 6 of the next
    # (the first 12 words with one bank).
    if env.banks > 1:
        boundary = last_bank << env.addr_w
        words = list(range(boundary - 6, boundary + 6))
    else:
        words = [env.word(0, i) for i in range(12)]
    first, last = words[0], words[-1]

    async def run_passes(reads):
        monitor = ScrubMonitor(env, min(words), max(words))
        env.cycle_hooks.append(monitor)
        await env.reg_write(sem.CTRL, env.model.ctrl | 4)
        while len(monitor.reads) < reads:
            await RisingEdge(env.dut.clk_i)
        await stop_scrub(env, monitor)
        await env.quiesce()
        env.cycle_hooks.remove(monitor)
        assert not monitor.order_errors, f"scrub order: {monitor.order_errors[:4]}"

    async def body():
        await env.set_timing(timing((1, 1, 1, 1, 1, 2)))
        await env.fill(words, rng)
        await env.reg_write(sem.SCRUB_INTERVAL, 16)
        await env.reg_write(sem.SCRUB_START, first if env.banks > 1 else words[0])
        await env.reg_write(sem.SCRUB_END, last if env.banks > 1 else words[-1])
        await env.check_registers([sem.SCRUB_STATUS])
        await env.reg_write(sem.CTRL, 0x0)
        plant(env, rng, words, 4, bits=1)
        plant(env, rng, words, 2, bits=2)
        await run_passes(2 * len(words) + 3)
        await env.checkpoint()
        await env.reg_write(sem.CTRL, 0x3)
        await run_passes(len(words))
        await env.checkpoint()
        await env.reg_write(sem.SCRUB_START, words[5])
        await env.reg_write(sem.SCRUB_END, words[2])
        await env.check_registers([sem.SCRUB_STATUS])
        await run_passes(4)
        await env.checkpoint()

    await env.guarded(body(), 20_000)


@cocotb.test()
async def test_write_back_hazards(dut):
    """A correctable read followed at once by a write, a partial write or a
    read of the same word or of another word or bank, with HOLD = 0 (the
    next operation parked behind the write-back) and HOLD > 0: the
    write-back never overwrites newer data; CYC dropped with responses
    outstanding."""
    env = await new_env(dut)
    rng = rng_for(131)
    words = pool(env, per_bank=8)

    async def body():
        await env.set_timing(MIN)
        await env.fill(words, rng)
        for values in ((1, 0, 1, 0, 0, 0), (2, 1, 1, 0, 1, 1), (1, 0, 2, 1, 0, 2), (3, 2, 2, 2, 1, 0)):
            await env.set_timing(timing(values))
            for _ in range(12):
                a = rng.choice(words)
                b = rng.choice([w for w in words if w != a])
                env.flip(a, 1 << rng.randrange(39))
                follow = rng.choice(["write a", "partial a", "read a", "read b", "write b",
                                     "partial b"])
                env.submit("mem", False, a)
                target = a if follow.endswith("a") else b
                if follow.startswith("write"):
                    env.submit("mem", True, target, rng.getrandbits(32))
                elif follow.startswith("partial"):
                    env.submit("mem", True, target, rng.getrandbits(32), rng.randint(1, 14))
                else:
                    env.submit("mem", False, target)
                env.submit("mem", False, a)
                if rng.random() < 0.3:
                    env.mem.drop_cyc = rng.randint(1, 4)
                await env.drain()
            await env.checkpoint()

    await env.guarded(body(), 30_000)


@cocotb.test()
async def test_irq_timing(dut):
    """The interrupt outputs are flops of IRQ_STATUS & IRQ_ENABLE: a write
    accepted in cycle a changes them in cycle a + 2 (the cycle after the
    cycle after its ACK)."""
    env = await new_env(dut)
    rng = rng_for(141)
    words = pool(env, per_bank=2)
    edges = []

    def watch(cycle):
        edges.append((cycle, int(env.dut.irq_corr_o.value), int(env.dut.irq_uncorr_o.value)))

    def level(cycle):
        return next((c, u) for k, c, u in edges if k == cycle)

    async def body():
        await env.set_timing(MIN)
        await env.fill(words, rng)
        env.flip(words[0], 1 << 3)
        env.flip(words[1], 3)
        await env.mem_read(words[0])
        env.submit("mem", False, words[1])
        await env.quiesce()
        env.cycle_hooks.append(watch)
        for offset, value in ((sem.IRQ_ENABLE, 0x1), (sem.IRQ_ENABLE, 0x0), (sem.IRQ_ENABLE, 0x7),
                              (sem.IRQ_STATUS, 0x2), (sem.IRQ_STATUS, 0x1),
                              (sem.IRQ_ENABLE, 0x6)):
            before = env.model.irq_outputs()
            op = await env.reg_write(offset, value)
            after = env.model.irq_outputs()
            await env.cycles(3)
            a = op.accept_cycle
            got = (level(a + 1), level(a + 2))
            if got != (before, after):
                env.fail(f"write 0x{value:x} to {sem.REG_NAMES[offset]} accepted at {a}: "
                         f"outputs {got} in cycles a+1, a+2, expected {(before, after)}")
        env.cycle_hooks.remove(watch)
        await env.checkpoint()

    await env.guarded(body(), 5_000)


# -- protection, diagnostics, banks ------------------------------------------------------

@cocotb.test()
async def test_write_protection(dut):
    """Two ranges, inclusive bounds, enables, every write kind refused and
    logged, reads allowed, unmapped first, LOG_CLEAR and the interrupt."""
    env = await new_env(dut)
    rng = rng_for(71)
    base0 = env.word(0, 200)
    bankb = env.banks - 1
    base1 = env.word(bankb, 300)
    words = [base0 + i for i in range(-2, 12)] + [base1 + i for i in range(-2, 12)]

    async def body():
        await env.set_timing(MIN)
        await env.fill(words, rng)
        for en in (1, 2, 3, 0, 3):
            await env.reg_write(sem.WP0_START, base0)
            await env.reg_write(sem.WP0_END, base0 + 5)
            await env.reg_write(sem.WP1_START, base1 + 3)
            await env.reg_write(sem.WP1_END, base1 + 3)
            await env.reg_write(sem.WP_CTRL, en)
            for adr in words:
                env.submit("mem", True, adr, rng.getrandbits(32), rng.choice([0xF, 0x3, 0x0, 0x8]))
                env.submit("mem", False, adr)
            await env.checkpoint()
            await env.reg_write(sem.IRQ_STATUS, 0x4 if en != 3 else 0)
        # Unmapped addresses inside an enabled range: ERR without a WP_LOG entry.
        if env.banks < 4:
            low = env.banks << env.addr_w
            await env.reg_write(sem.WP1_START, low - 2)
            await env.reg_write(sem.WP1_END, low + 4)
            await env.reg_write(sem.WP_CTRL, 2)
            for adr in range(low - 2, low + 5):
                env.submit("mem", True, adr, 5)
            await env.checkpoint()
        await env.reg_write(sem.LOG_CLEAR, 1)
        await env.checkpoint()

    await env.guarded(body(), 30_000)


@cocotb.test()
async def test_diagnostics(dut):
    """XOR mask and check-bit override on posted and partial writes, taken
    once and only by bus writes, DIAG_LAST_CB, disarming."""
    env = await new_env(dut)
    rng = rng_for(81)
    words = [env.word(0, 400 + i) for i in range(16)]

    async def arm(xor_data=0, xor_cb=0, ovr=None, ctrl=1):
        await env.reg_write(sem.DIAG_XOR_DATA, xor_data)
        await env.reg_write(sem.DIAG_XOR_CB, xor_cb)
        if ovr is not None:
            await env.reg_write(sem.DIAG_CB_OVR, ovr)
        await env.reg_write(sem.DIAG_CTRL, ctrl)

    async def body():
        await env.set_timing(MIN)
        await env.fill(words, rng)
        w = words
        # Single data-bit error planted by a posted write, read back corrected.
        await arm(xor_data=1 << 5)
        env.submit("mem", True, w[0], 0xCAFE_F00D)
        env.submit("mem", True, w[1], 0x1111_1111)          # arm already taken
        await env.checkpoint()
        env.submit("mem", False, w[0])
        await env.checkpoint()
        # Check-bit error, then a double error.
        await arm(xor_cb=1 << 3)
        env.submit("mem", True, w[2], 0x0BAD_CAFE)
        await env.quiesce()
        await arm(xor_data=0x0000_0101)
        env.submit("mem", True, w[3], 0x55AA_55AA)
        env.submit("mem", False, w[2])
        env.submit("mem", False, w[3])
        await env.checkpoint()
        # Override, and override with the XOR mask after it.
        await arm(ovr=0x5A, ctrl=2)
        env.submit("mem", True, w[4], 0x1234_5678)
        await env.quiesce()
        await arm(xor_cb=0x01, ovr=0x33, ctrl=3)
        env.submit("mem", True, w[5], 0x8765_4321)
        env.submit("mem", False, w[4])
        env.submit("mem", False, w[5])
        await env.checkpoint()
        # A partial write takes the arm; SEL = 0 and refused writes do not.
        await env.reg_write(sem.WP0_START, w[7])
        await env.reg_write(sem.WP0_END, w[7])
        await env.reg_write(sem.WP_CTRL, 1)
        await arm(xor_data=1 << 30)
        env.submit("mem", True, w[6], 0xFFFF_FFFF, 0)
        env.submit("mem", True, w[7], 0xFFFF_FFFF)
        env.submit("mem", True, w[8], 0xA5A5_A5A5, 0x6)
        env.submit("mem", False, w[8])
        await env.checkpoint()
        # A write-back does not take the arm, the next bus write does.
        env.flip(w[9], 1 << 12)
        await arm(xor_data=1 << 1)
        env.submit("mem", False, w[9])
        env.submit("mem", True, w[10], 0x0F0F_0F0F)
        await env.checkpoint()
        # Disarming by writing 0; an RMW whose read is uncorrectable writes
        # nothing and leaves the arm for the next write.
        await arm(xor_data=1 << 2)
        await env.reg_write(sem.DIAG_CTRL, 0)
        env.submit("mem", True, w[11], 0x7777_7777)
        await env.checkpoint()
        env.flip(w[12], 0x3 << 20)
        await arm(xor_data=1 << 9)
        env.submit("mem", True, w[12], 0x9999_9999, 0x1)
        await env.checkpoint()
        env.submit("mem", True, w[13], 0x4444_4444)
        env.submit("mem", False, w[13])
        await env.checkpoint()

    await env.guarded(body(), 30_000)


@cocotb.test()
async def test_bank_switching(dut):
    """Traffic that alternates banks under several TA_BANK settings; the SRAM
    model checks the idle cycles between banks."""
    env = await new_env(dut)
    rng = rng_for(91)
    words = pool(env, per_bank=12)

    async def body():
        await env.set_timing(MIN)
        await env.fill(words, rng)
        for ta_bank in (0, 1, 3, 7):
            await env.set_timing(timing((rng.randint(1, 2), rng.randint(0, 2), rng.randint(1, 2),
                                         rng.randint(0, 1), rng.randint(0, 1), ta_bank)))
            for k in range(40):
                bank = k % env.banks
                adr = rng.choice([w for w in words if w >> env.addr_w == bank])
                if rng.random() < 0.5:
                    env.submit("mem", False, adr)
                else:
                    env.submit("mem", True, adr, rng.getrandbits(32), rng.choice([0xF, 0x3]))
            await env.checkpoint()

    await env.guarded(body(), 40_000)


# -- timing sweep and the performance figures ----------------------------------------------

async def measure(env, t, words):
    """The four performance figures at timing `t`, in cycles."""
    await env.set_timing(t)
    bank0 = [w for w in words if w >> env.addr_w == 0]
    # Clean words only: a correctable read would add its write-back.
    for adr in bank0[:12]:
        env.submit("mem", True, adr, env.rng.getrandbits(32))
    latencies = []
    for adr in bank0[:3]:
        await env.quiesce()
        op = await env.mem_read(adr)
        latencies.append(op.resp_cycle - op.accept_cycle)
    await env.quiesce()
    ops = [env.submit("mem", False, adr) for adr in bank0[:12]]
    await env.complete(ops[-1])
    spacing = max(b.resp_cycle - a.resp_cycle for a, b in zip(ops, ops[1:]))
    await env.quiesce()
    ops = [env.submit("mem", True, adr, 0x1000 + n) for n, adr in enumerate(bank0[:env.depth + 3])]
    await env.complete(ops[-1])
    posted = max(op.resp_cycle - op.accept_cycle for op in ops)
    await env.quiesce()
    partial = []
    for adr in bank0[3:5]:
        await env.quiesce()
        op = await env.complete(env.submit("mem", True, adr, 0xAB, 0x1))
        partial.append(op.resp_cycle - op.accept_cycle)
    await env.quiesce()
    return max(latencies), spacing, posted, max(partial)


@cocotb.test()
async def test_timing_sweep(dut):
    """Every sweep setting: random traffic with upsets under the SRAM model's
    checks at that setting, and the performance figures measured in cycles
    against the targets (recorded for make test). With WBUF_DEPTH = 1 the
    back-to-back figure is the known miss, asserted at its exact value, so a
    change either way (the day the figure is met too) fails."""
    env = await new_env(dut)
    rng = rng_for(101)
    words = pool(env, per_bank=16)
    failed = []
    params = env.params_text()

    async def body():
        await env.set_timing(MIN)
        await env.fill(words, rng)
        for values in SWEEP:
            t = timing(values)
            fig = sem.timing_figures(t)
            read, spacing, posted, partial = await measure(env, t, words)
            partial_target = 2 * read + 2
            name = "S{} RW{} W{} H{} TA{} TB{}".format(*values)
            gated = fig["partial_holds"]
            known = f", known miss: exactly {fig['b2b_depth1']}" if env.depth == 1 else ""
            record_target(
                f"sram_edac {params} timing {name}: read {read} (target {fig['read_target']}, "
                f"design {fig['read_design']}); back-to-back {spacing}/word (target "
                f"{fig['b2b_target']}{known}); posted write {posted} (target 1); partial write "
                f"{partial} (target {partial_target}{'' if gated else ', not gated'}, design "
                f"{fig['partial_design']})")
            if read > fig["read_target"]:
                failed.append(f"{name}: read {read} > {fig['read_target']}")
            if env.depth == 1 and spacing != fig["b2b_depth1"]:
                failed.append(f"{name}: back-to-back {spacing} at WBUF_DEPTH = 1, the known "
                              f"figure is {fig['b2b_depth1']}")
            if env.depth > 1 and spacing > fig["b2b_target"]:
                failed.append(f"{name}: back-to-back {spacing} > {fig['b2b_target']}")
            if posted != 1:
                failed.append(f"{name}: posted write {posted} != 1")
            if gated and partial > partial_target:
                failed.append(f"{name}: partial write {partial} > {partial_target}")
            plant(env, rng, words, 3)
            random_burst(env, rng, words, 30, reg_traffic=0.1)
            await env.checkpoint()

    await env.guarded(body(), 150_000)
    assert not failed, "performance target missed: " + "; ".join(failed)


# -- reset in operation, random initial state ---------------------------------------------

# Where each trial's reset falls (anywhere, or while a posted write's we_n or
# a read's oe_n is low) and the HOLD it runs at: at HOLD = 0 the address may
# change at the clock edge at which a strobe rises, never at a reset.
RESET_CUTS = [("any", 1), ("write", 1), ("write", 0), ("any", 0), ("read", 1), ("any", 1),
              ("write", 2), ("read", 0)]


async def wait_strobe(env, pin, limit=200):
    """Wait for a clock edge after which strobe `pin` is low."""
    for _ in range(limit):
        await RisingEdge(env.dut.clk_i)
        await ReadOnly()
        if not int(getattr(env.dut.u_dut, pin).value):
            return
    raise AssertionError(f"no {pin} strobe to cut within {limit} cycles")


@cocotb.test()
async def test_reset_in_operation(dut):
    """Reset with posted writes (and reads) in flight, at random and in the
    strobe of a posted write or a read, at HOLD > 0 and HOLD = 0: no stale
    responses, no pin activity afterwards, no address, chip-select or data
    change as the strobe rises (the SRAM model), registers at reset values,
    each in-flight word old or new (one cut word may be anything), and
    normal operation after."""
    env = await new_env(dut)
    rng = rng_for(111)
    words = pool(env, per_bank=8)

    async def body():
        for trial, (cut, hold) in enumerate(RESET_CUTS):
            t = timing((2, 1, rng.randint(2, 6), hold, 1, 1))
            await env.set_timing(t)
            if trial == 0:
                await env.fill(words, rng)
            old = {adr: env.model.mem[adr] for adr in words}
            new = {adr: {old[adr]} for adr in words}
            for k in range(env.depth + 4):
                adr = rng.choice(words)
                write = rng.random() < 0.8
                if k == 0 and cut != "any":
                    write = cut == "write"
                if write:
                    op = env.submit("mem", True, adr, rng.getrandbits(32))
                    new[adr].add(sem.encode(op.dat))
                else:
                    env.submit("mem", False, adr)
            if cut == "any":
                await env.cycles(rng.randint(2, 3 + 4 * env.depth))
            else:
                await wait_strobe(env, "sram_we_n_o" if cut == "write" else "sram_oe_n_o")
            await env.reset()
            await ReadOnly()
            writes = int(env.dut.chk_pin_writes_o.value)
            await env.cycles(40)
            await ReadOnly()
            if int(env.dut.chk_pin_writes_o.value) != writes:
                env.fail("pin writes after reset")
            await NextTimeStep()
            odd = []
            for adr in words:
                got = env.backdoor_read(adr)
                if got not in new[adr]:
                    odd.append(adr)
                env.model.mem[adr] = got
                env.claim(adr)
            assert len(odd) <= 1, f"words neither old nor new after reset: {[hex(a) for a in odd]}"
            await env.check_registers()
            env.check_protocol()
            for adr in odd:
                env.submit("mem", True, adr, rng.getrandbits(32))
            await env.set_timing(MIN)
            random_burst(env, rng, words, 20, odd=0.0)
            await env.checkpoint()

    await env.guarded(body(), 60_000)


class PinLog:
    """Sim times (ps) of the clock's rising edges and of every change of the
    strobe, output-enable and chip-select pins, from edge triggers."""

    PINS = ("sram_oe_n_o", "sram_dq_oe_o", "sram_cb_oe_o", "sram_ce_n_o")

    def __init__(self, dut):
        self.edges = []
        self.changes = {name: [] for name in self.PINS}
        cocotb.start_soon(self._clock(dut.clk_i))
        for name in self.PINS:
            cocotb.start_soon(self._pin(name, getattr(dut.u_dut, name)))

    async def _clock(self, clk):
        while True:
            await RisingEdge(clk)
            self.edges.append(get_sim_time("ps"))

    async def _pin(self, name, signal):
        while True:
            await ValueChange(signal)
            self.changes[name].append((get_sim_time("ps"), int(signal.value)))

    def value_at(self, name, time):
        """The pin's value as last changed at or before `time`."""
        older = [value for when, value in self.changes[name] if when <= time]
        return older[-1] if older else None

    def next_change(self, name, after, value=None):
        """First change of the pin later than `after` (to `value`, if given)."""
        for when, got in self.changes[name]:
            if when > after and (value is None or got == value):
                return when, got
        raise AssertionError(f"no change of {name} after {after} ps")

    def last_cycle_before(self, time):
        """The cycle (index of its opening edge) in which the level left at
        `time` was last shown: a change at an edge ends the cycle before it,
        one between edges (a reset) the cycle it falls in."""
        return bisect_left(self.edges, time) - 1

    def cycle_of(self, time):
        """The cycle in which a change at `time` first shows."""
        return bisect_right(self.edges, time) - 1


async def cut_read(env, adr, offset, reset_cycles):
    """A read of `adr`; in its strobe cycle `offset` (0: the first) rst_ni
    falls between two clock edges and rises after `reset_cycles` more.
    Returns the time it fell."""
    env.submit("mem", False, adr)
    await wait_strobe(env, "sram_oe_n_o")
    for cycle in range(1, offset + 1):
        await RisingEdge(env.dut.clk_i)
        await ReadOnly()
        assert not int(env.dut.u_dut.sram_oe_n_o.value), f"oe_n high in strobe cycle {cycle}"
    fell = get_sim_time("ps") + CLOCK_PS // 3
    await env.pulse_reset(reset_cycles)
    return fell


async def request_after_reset(env, we, adr, dat=0):
    """Present a request in the first cycle the block is out of reset (its
    synchronized reset released, STALL low), so that it is taken in that
    cycle, with the SRAM checks back on; the memory master then owns it as
    accepted, against the model after its reset."""
    dut = env.dut
    for _ in range(8):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.u_dut.rst_sync_n.value):
            break
    else:
        raise AssertionError("the block still in reset 8 cycles after rst_ni rose")
    assert not int(dut.mem_stall_o.value), "STALL high as the block leaves reset"
    await NextTimeStep()
    op = WbOp("mem", we, adr, dat, 0xF)
    for name, value in (("we_i", int(we)), ("adr_i", adr), ("dat_i", op.dat), ("sel_i", 0xF),
                        ("cyc_i", 1), ("stb_i", 1)):
        getattr(dut, f"mem_{name}").value = value
    dut.chk_en_i.value = 1
    env.resync_after_reset()
    op.accept_cycle = env.cycle
    env.predict(op)
    env.mem.outstanding.append(op)
    env.mem.history.append(op)
    return op


@cocotb.test()
async def test_reset_cut_read_turnaround(dut):
    """A read cut by reset in its first, a middle and its last strobe cycle,
    by a one-cycle and a two-cycle reset, then a request taken in the first
    cycle the block is out of reset, TIMING at its reset value (specification,
    Operations, Reset in operation; Pin timing, Turnarounds). A posted write to
    the same bank: at least TA_RW idle cycles (nothing driven, oe_n high)
    between the cut read's last oe_n-low cycle (the one reset raised it in)
    and the write's data drive, since the cut read has no hold; the written
    word is the model's codeword, the read's word is untouched. With BANKS > 1,
    a read of bank 0 after the read cut on bank 1: at least TA_BANK cycles
    with every chip select high. Measured on the pins; the SRAM model checks
    the same across reset."""
    env = await new_env(dut)
    rng = rng_for(121)
    pins = PinLog(dut)
    ta_rw, ta_bank = sem.RESET_TIMING["ta_rw"], sem.RESET_TIMING["ta_bank"]
    rdwait = sem.RESET_TIMING["rdwait"]
    read_word, write_word, bank0_word = env.word(0, 64), env.word(0, 65), env.word(0, 66)
    bank1_word = env.word(1, 64) if env.banks > 1 else None
    all_high = (1 << env.banks) - 1
    rw_idle = {}
    bank_idle = {}
    failed = []

    async def write_case(offset, reset_cycles):
        data = rng.getrandbits(32)
        fell = await cut_read(env, read_word, offset, reset_cycles)
        await request_after_reset(env, True, write_word, data)
        await env.quiesce()
        rose, _ = pins.next_change("sram_oe_n_o", fell - 1)
        assert rose == fell and pins.value_at("sram_oe_n_o", rose) == 1, \
            f"oe_n did not rise on the reset at {fell} ps"
        drives = [pins.next_change(name, rose, 1)[0] for name in ("sram_dq_oe_o", "sram_cb_oe_o")]
        drive = min(drives)
        for name in ("sram_dq_oe_o", "sram_cb_oe_o"):
            assert pins.value_at(name, rose) == 0, f"{name} high as the reset cut the read"
        falls = [when for when, value in pins.changes["sram_oe_n_o"] if rose < when <= drive]
        assert not falls, f"oe_n fell at {falls} ps, before the write's data drive"
        idle = pins.cycle_of(drive) - pins.last_cycle_before(rose) - 1
        rw_idle[(reset_cycles, offset)] = idle
        if idle < ta_rw:
            failed.append(f"{reset_cycles}-cycle reset in strobe cycle {offset}: the write drove "
                          f"its data after {idle} idle cycles, TA_RW = {ta_rw}")
        want = sem.encode(data)
        if env.model.mem[write_word] != want:
            failed.append(f"model holds 0x{env.model.mem[write_word]:010x} for the write")
        got = env.backdoor_read(write_word)
        if got != want:
            failed.append(f"written word 0x{got:010x}, expected 0x{want:010x}")
        env.check_memory([read_word, write_word])

    async def bank_case(offset, reset_cycles):
        fell = await cut_read(env, bank1_word, offset, reset_cycles)
        op = await request_after_reset(env, False, bank0_word)
        await env.complete(op)
        await env.quiesce()
        assert op.kind == "ack", f"read of bank 0 after reset: {op.kind}"
        high, _ = pins.next_change("sram_ce_n_o", fell - 1, all_high)
        assert pins.value_at("sram_ce_n_o", fell) == all_high & ~2, \
            "bank 1's chip select alone not low as the reset cut the read"
        low, ce_n = pins.next_change("sram_ce_n_o", high)
        assert ce_n == all_high & ~1, f"chip selects 0x{ce_n:x} after the cut, expected bank 0"
        idle = pins.cycle_of(low) - pins.last_cycle_before(high) - 1
        bank_idle[(reset_cycles, offset)] = idle
        if idle < ta_bank:
            failed.append(f"{reset_cycles}-cycle reset in strobe cycle {offset}: bank 0 selected "
                          f"after {idle} cycles with every chip select high, TA_BANK = {ta_bank}")
        env.check_memory([bank1_word, bank0_word])

    async def body():
        await env.fill([read_word, write_word, bank0_word] + ([bank1_word] if bank1_word else []),
                       rng)
        violations = int(dut.chk_violations_o.value)
        for reset_cycles in (1, 2):
            for offset in (0, rdwait // 2, rdwait):
                await write_case(offset, reset_cycles)
                if env.banks > 1:
                    await bank_case(offset, reset_cycles)
        await env.check_registers()
        violations = int(dut.chk_violations_o.value) - violations
        if violations:
            failed.append(f"SRAM model: {violations} protocol violations, kinds "
                          f"0x{int(dut.chk_violation_kinds_o.value):04x}")

    def figures(idle):
        return ", ".join(f"{cycles}-cycle reset, strobe cycle {offset}: {count}"
                         for (cycles, offset), count in sorted(idle.items()))

    await env.guarded(body(), 20_000)
    params = env.params_text()
    dut._log.info(f"reset cut read {params}: idle cycles before the write's data drive, min "
                  f"{min(rw_idle.values())} (TA_RW {ta_rw}): {figures(rw_idle)}")
    if env.banks > 1:
        dut._log.info(f"reset cut read {params}: cycles with every chip select high before bank "
                      f"0, min {min(bank_idle.values())} (TA_BANK {ta_bank}): "
                      f"{figures(bank_idle)}")
    else:
        dut._log.info(f"reset cut read {params}: the bank turnaround does not apply at BANKS = 1")
    assert not failed, "; ".join(failed)


TMR_REGISTERS = ["u_regs.u_cfg_tmr", "u_mem_port.u_queue_tmr", "u_seq.u_state_tmr",
                 "u_scrub.u_state_tmr"]


@cocotb.test()
async def test_tmr_upsets(dut):
    """One copy of a random bit of a random TMR register flipped mid-cycle
    every 3 to 20 cycles during random traffic with the scrubber on: every
    response, register and SRAM word as without upsets, TMR_MISMATCH equal
    to the number of flips."""
    env = await new_env(dut)
    rng = rng_for(121)
    words = pool(env, per_bank=12)
    scrub_first = env.word(0, 0)
    scrub_words = list(range(scrub_first, scrub_first + 16))
    state = {"on": False, "flips": 0}
    registers = []
    for path in TMR_REGISTERS:
        handle = env.dut.u_dut
        for name in path.split("."):
            handle = getattr(handle, name)
        registers.append(handle)

    async def flipper():
        while True:
            await env.cycles(rng.randint(3, 20))
            if not state["on"]:
                continue
            await Timer(CLOCK_PS // 2, unit="ps")
            handle = rng.choice(registers)
            copy = getattr(handle, rng.choice(["copy_a_q", "copy_b_q", "copy_c_q"]))
            width = len(copy.value)
            copy.value = int(copy.value) ^ 1 << rng.randrange(width)
            state["flips"] += 1

    async def pause():
        state["on"] = False
        await env.cycles(3)
        env.model.tmr_mismatch = state["flips"]

    async def body():
        await env.set_timing(MIN)
        await env.fill(words + scrub_words, rng)
        await env.reg_write(sem.SCRUB_INTERVAL, 16)
        await env.reg_write(sem.SCRUB_START, scrub_words[0])
        await env.reg_write(sem.SCRUB_END, scrub_words[-1])
        monitor = ScrubMonitor(env, scrub_words[0], scrub_words[-1])
        env.cycle_hooks.append(monitor)
        task = cocotb.start_soon(flipper())
        env.tmr_flipping = True
        for burst in range(7):
            state["on"] = True
            await env.reg_write(sem.CTRL, 0x7)
            if burst < 6:
                random_burst(env, rng, words, 60)
                await env.drain()
            else:
                await env.cycles(400)      # idle: the scrubber and the vote only
            await stop_scrub(env, monitor)
            await pause()
            await env.checkpoint()
        task.cancel()
        env.tmr_flipping = False
        env.cycle_hooks.remove(monitor)
        assert not monitor.order_errors, f"scrub order: {monitor.order_errors[:4]}"
        assert len(monitor.reads) > 20, len(monitor.reads)
        assert state["flips"] > 100, state["flips"]

    await env.guarded(body(), 60_000)


# -- scrub intervals shorter than a scrub operation ---------------------------------------

async def await_answer(env, op, bound):
    """Wait up to `bound` cycles after acceptance for the answer to `op`;
    returns its latency, or None."""
    for _ in range(bound + 16):
        if op.resp_cycle is not None:
            return op.resp_cycle - op.accept_cycle
        await RisingEdge(env.dut.clk_i)
    return None


@cocotb.test()
async def test_scrub_interval_starvation(dut):
    """SCRUB_INTERVAL 16 at the reset TIMING, where a clean scrub read (T_RD + 1
    = 31 cycles) outlasts the interval and a read is due at every operation
    boundary: a memory read 300 cycles after the scrubber is enabled is
    answered within the response bound, every scrub read starts within W of
    falling due, and the scrubber completes a pass."""
    env = await new_env(dut)
    rng = rng_for(151)
    first, last, target = 100, 200, 1000
    fig = sem.timing_figures(env.timing)
    bound = sem.response_bound(env.timing, env.depth)

    async def body():
        # Clean contents through the backdoor: the bus sees only the register
        # writes and the one read.
        for adr in [*range(first, last + 1), target]:
            codeword = sem.encode(rng.getrandbits(32))
            env.backdoor_write(adr, codeword)
            env.model.mem[adr] = codeword
        monitor = ScrubMonitor(env, first, last)
        env.cycle_hooks.append(monitor)
        await env.reg_write(sem.SCRUB_INTERVAL, 16)
        await env.reg_write(sem.SCRUB_START, first)
        await env.reg_write(sem.SCRUB_END, last)
        enable = await env.reg_write(sem.CTRL, 0x7)
        due0 = first_due(enable, 16)
        await env.cycles(300)
        op = env.submit("mem", False, target)
        latency = await await_answer(env, op, bound)
        record_target(f"sram_edac {env.params_text()} scrub interval 16, reset timing: read "
                      f"answered in {latency} cycles (bound {bound}); "
                      f"{len(monitor.reads)} scrub reads by then")
        assert op.accept_cycle is not None, "the read was never accepted"
        assert latency is not None, f"read of word {target} not answered within {bound} cycles"
        assert latency <= bound, f"read of word {target} answered in {latency} > {bound} cycles"
        count = last - first + 1
        for _ in range((count + 1) * (16 + fig["w"])):
            if env.model.scrub_passes:
                break
            await RisingEdge(env.dut.clk_i)
        await end_scrub(env)
        await env.quiesce()
        env.cycle_hooks.remove(monitor)
        assert not monitor.order_errors, f"scrub order: {monitor.order_errors[:4]}"
        assert env.model.scrub_passes >= 1, f"no pass in {len(monitor.reads)} scrub reads"
        delays = scrub_start_delays(monitor, due0, 16)
        record_target(f"sram_edac {env.params_text()} scrub interval 16, reset timing: "
                      f"{len(monitor.reads)} scrub reads, {env.model.scrub_passes} passes, each "
                      f"started {min(delays)} to {max(delays)} cycles after due (W {fig['w']})")
        assert max(delays) <= fig["w"], f"scrub read started {max(delays)} > W = {fig['w']} " \
            "cycles after falling due"
        await env.checkpoint()

    await env.guarded(body(), 40_000)


# (SETUP, RDWAIT, WRWIDTH, HOLD, TA_RW, TA_BANK) where a scrub operation outlasts
# SCRUB_INTERVAL = 16: the reset value (T_SCRUB 67), HOLD 2 (T_SCRUB 29), and
# HOLD 0 (T_SCRUB 20), where a write-back parks the operation begun after it.
SHORT_INTERVAL_TIMINGS = [(7, 15, 15, 7, 7, 7), (4, 7, 5, 2, 3, 7), (3, 6, 4, 0, 2, 3)]
UNORDERED_LOG = (sem.FIRST_ERR_ADDR, sem.FIRST_ERR_INFO, sem.LAST_ERR_ADDR, sem.LAST_ERR_INFO)


@cocotb.test()
async def test_short_scrub_intervals(dut):
    """SCRUB_INTERVAL from 16 to beyond T_SCRUB at three timings, with every
    scrub read correcting a planted upset (write-back), under a stream of
    corrected bus reads (write-backs), partial writes (parked behind them at
    HOLD = 0), posted writes and bank switches: every request answered within
    the response bound and as the model predicts, every scrub read started
    within W of falling due, and the scrubber progressing (reads, passes)."""
    env = await new_env(dut)
    rng = rng_for(161)
    scrub_words = [env.word(0, 8 + i) for i in range(6)]
    per_bank = 48 // env.banks
    spread = [env.word(bank, index) for bank in range(env.banks)
              for index in rng.sample(range(64, 1 << env.phys_w), per_bank)]
    rng.shuffle(spread)
    # Read-only words get an upset before each read (two halves, used in
    # turn, so a word's write-back is long done before its next upset).
    halves = [spread[0:12], spread[12:24]]
    write_words = spread[24:]
    state = {"scrubbing": False}

    async def replant(monitor):
        """Each scrub read corrects an upset: the word read before it gets a
        new one once the next scrub read has begun (its write-back is done)."""
        seen = 0
        while state["scrubbing"]:
            await RisingEdge(env.dut.clk_i)
            if len(monitor.reads) > seen:
                seen = len(monitor.reads)
                if seen > 1:
                    previous = monitor.reads[-2][1]
                    if sem.syndrome(env.model.mem[previous]) == 0:
                        env.flip(previous, 1 << rng.randrange(39))

    def batch(half, size=16):
        readable = rng.sample(halves[half], len(halves[half]))
        ops = []
        for _ in range(size):
            pick = rng.random()
            if pick < 0.45 and readable:
                adr = readable.pop()
                env.flip(adr, 1 << rng.randrange(39))
                ops.append(env.submit("mem", False, adr))
            elif pick < 0.55:
                ops.append(env.submit("mem", False, rng.choice(write_words)))
            elif pick < 0.8:
                ops.append(env.submit("mem", True, rng.choice(write_words), rng.getrandbits(32),
                                      rng.randint(1, 14)))
            else:
                ops.append(env.submit("mem", True, rng.choice(write_words), rng.getrandbits(32)))
        return ops

    async def body():
        await env.set_timing(MIN)
        await env.fill(scrub_words + spread, rng)
        await env.reg_write(sem.SCRUB_START, scrub_words[0])
        await env.reg_write(sem.SCRUB_END, scrub_words[-1])
        for values in SHORT_INTERVAL_TIMINGS:
            t = timing(values)
            await env.set_timing(t)
            fig = sem.timing_figures(t)
            bound = sem.response_bound(t, env.depth)
            intervals = sorted({16, (16 + fig["t_scrub"]) // 2, fig["t_scrub"],
                                fig["t_scrub"] + 16})
            for interval in intervals:
                plant(env, rng, scrub_words, len(scrub_words))
                passes = env.model.scrub_passes
                await env.reg_write(sem.SCRUB_INTERVAL, interval)
                monitor = ScrubMonitor(env, scrub_words[0], scrub_words[-1])
                env.cycle_hooks.append(monitor)
                state["scrubbing"] = True
                task = cocotb.start_soon(replant(monitor))
                enable = await env.reg_write(sem.CTRL, 0x7)
                due0 = first_due(enable, interval)
                ops = []
                for number in range(4):
                    ops += batch(number % 2)
                    await env.guarded(env.drain(), 16 * bound)
                stopped = await end_scrub(env)
                state["scrubbing"] = False
                await env.quiesce()
                task.cancel()
                env.cycle_hooks.remove(monitor)
                name = "S{} RW{} W{} H{} TA{} TB{}".format(*values)
                latency = max(op.resp_cycle - op.accept_cycle for op in ops)
                delays = scrub_start_delays(monitor, due0, interval)
                floor = (stopped - due0 - fig["w"]) // (interval + fig["w"]) + 1
                record_target(
                    f"sram_edac {env.params_text()} timing {name} scrub interval {interval}: "
                    f"longest response {latency} cycles (bound {bound}); latest scrub read "
                    f"start {max(delays)} cycles after due (W {fig['w']}); "
                    f"{len(monitor.reads)} scrub reads (at least {floor}), "
                    f"{env.model.scrub_passes - passes} passes")
                assert not monitor.order_errors, f"scrub order: {monitor.order_errors[:4]}"
                assert latency <= bound, f"{name} interval {interval}: a request answered " \
                    f"{latency} > {bound} cycles after acceptance"
                assert max(delays) <= fig["w"], f"{name} interval {interval}: scrub read " \
                    f"started {max(delays)} > W = {fig['w']} cycles after falling due"
                assert len(monitor.reads) >= floor, f"{name} interval {interval}: " \
                    f"{len(monitor.reads)} scrub reads, fewer than {floor}"
                assert env.model.scrub_passes > passes, f"{name} interval {interval}: no pass"
                # The log keeps the pins' order of a bus read and a scrub read in
                # flight together, which the model (bus reads at acceptance)
                # does not follow: FIRST_ERR and LAST_ERR are left out, then
                # cleared with the memory side idle.
                await env.check_registers([offset for offset in sorted(sem.REG_NAMES)
                                           if offset not in UNORDERED_LOG])
                env.check_memory()
                env.check_protocol()
                await env.reg_write(sem.LOG_CLEAR, 1)
        await env.checkpoint()

    await env.guarded(body(), 400_000)
