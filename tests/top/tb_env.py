"""Top-level environment: clock, reset, a pipelined Wishbone master that checks
every response against the reference model, event monitors and backdoors."""

import json
import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, NextTimeStep, ReadOnly, RisingEdge, Timer, with_timeout

import sram_upset
from model import hsiao
from model import iv_model as ivm

CLOCK_PS = 13334          # 75 MHz
SETTLE = 6                # cycles an event takes to reach every status register
CHK_START = 1             # chk_verdict_e value of a start
RESPONSE_LIMIT = 64       # no access may wait longer for its ACK or ERR

# pool_grant_t, MSB first: valid, src[3], we, addr[13], wdata[72], tag[21]
GRANT_TAG_W, GRANT_WDATA_W, GRANT_ADDR_W = 21, 72, 13
GRANT_ADDR_LSB = GRANT_TAG_W + GRANT_WDATA_W
SRC_SCRUB_BIT = 2         # src_e order: init, fix, scrub, write queue, bus, command, gather/scatter

# The top's parameters: the specification's defaults, overridden by the JSON
# object a pytest entry hands the simulation in this environment variable
# (the same values it passes to the build).
PARAMS_ENV = "IV_TOP_PARAMS"
DEFAULT_PARAMS = {"CHANNELS": 8, "NREG": 512, "VLEN": 64, "SLICE": 16, "FIFO_DEPTH": 4,
                  "SCRUB_INTERVAL": 64}


def runner_params():
    """Parameters the runner built the top with (defaults where not given)."""
    params = dict(DEFAULT_PARAMS)
    text = os.environ.get(PARAMS_ENV, "")
    if text.strip():
        given = json.loads(text)
        unknown = set(given) - set(params)
        if unknown:
            raise AssertionError(f"{PARAMS_ENV}: unknown parameters {sorted(unknown)}")
        params.update({name: int(value) for name, value in given.items()})
    return params


class Inconclusive(AssertionError):
    """The test's traffic left an answer to timing; a test bug, never a pass."""


class BusOp:
    """One Wishbone request and what the model expects of it."""

    def __init__(self, we, adr, dat, sel):
        self.we = we
        self.adr = adr
        self.dat = dat
        self.sel = sel
        self.kind = None           # observed 'ack' / 'err'
        self.data = None           # observed read data
        self.expect = None         # ('ack'|'err', value, mask)
        self.accept_cycle = None
        self.resp_cycle = None
        self.done = Event()

    def __repr__(self):
        access = f"write 0x{self.dat:x}" if self.we else "read"
        return f"{access} @0x{self.adr:04x} sel 0x{self.sel:02x}"


class TopEnv:
    """Drives iron_vector and scoreboards it against iv_model.Engine.

    cocotbext-wishbone 2.0.1's WishboneMaster runs under cocotb 2.1 with 64-bit
    data and 8-bit SEL (test_cocotbext_wishbone_master uses it), but it keeps
    one request in flight: after each request it lowers STB until that
    request's ACK, so it never issues B4 pipelined requests back to back. The
    master here does: one request per cycle while STALL is low, responses
    matched in order, and the model consulted in the cycle a request is
    accepted, in order with the retirements seen in the same cycles.
    """

    def __init__(self, dut, seed=1, channels=None, nreg=None, fifo_depth=None, drive_bus=True,
                 slice_steps=None, scrub_interval=None):
        """Parameters left None come from the runner's parameters (runner_params);
        start() checks them against the PARAMS register."""
        params = runner_params()
        self.dut = dut
        self.drive_bus = drive_bus
        self.rng = random.Random(seed)
        self.channels = params["CHANNELS"] if channels is None else channels
        self.nreg = params["NREG"] if nreg is None else nreg
        self.fifo_depth = params["FIFO_DEPTH"] if fifo_depth is None else fifo_depth
        self.slice_steps = params["SLICE"] if slice_steps is None else slice_steps
        self.scrub_interval = params["SCRUB_INTERVAL"] if scrub_interval is None else scrub_interval
        channels = self.channels
        self.model = ivm.Engine(channels=channels, nreg=self.nreg, slice_steps=self.slice_steps,
                                fifo_depth=self.fifo_depth, scrub_interval=self.scrub_interval)
        self.cycle = 0
        self.errors = []
        self.in_reset = True
        # Bus master state
        self.queue = deque()
        self.presenting = None
        self.outstanding = deque()
        self.drop_cyc_cycles = 0
        # Event history (cycle of the last event per channel)
        self.last_event = [-(10 ** 9)] * channels
        self.retire_log = []       # (cycle, chan, kind, Retirement)
        self.start_log = []        # (cycle, chan)
        self.recent_retired = deque()   # (cycle, ranges-dict)
        self.retire_hooks = []
        self.cycle_hooks = []
        self.irq_rise = [None] * channels
        self.irq_prev = 0
        self.check_irq = True
        self.irq_write_cycle = [-(10 ** 9)] * channels
        self.wrap = None
        self.stats = Counter()

    # -- set-up ----------------------------------------------------------------
    async def start(self):
        dut = self.dut
        for name, value in (("wb_cyc_i", 0), ("wb_stb_i", 0), ("wb_we_i", 0), ("wb_adr_i", 0),
                            ("wb_dat_i", 0), ("wb_sel_i", 0xFF), ("rst_ni", 0)):
            getattr(dut, name).value = Immediate(value)
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
        self.wrap = dut.u_pool.u_sram
        cocotb.start_soon(self._cycle_loop())
        await self.guarded(self.reset(), 20 * self.nreg)
        if self.drive_bus:
            # The configuration the testbench assumes must be the design's.
            params = await self.read(ivm.global_addr(ivm.G_PARAMS), check=False)
            if params.kind != "ack" or params.data != self.model.params_word():
                raise AssertionError(
                    f"PARAMS {params.kind} 0x{params.data or 0:016x}, testbench configured for "
                    f"0x{self.model.params_word():016x} (channels {self.channels}, NREG "
                    f"{self.nreg}, SLICE {self.slice_steps}, FIFO_DEPTH {self.fifo_depth}, "
                    f"SCRUB_INTERVAL {self.scrub_interval})")

    async def wait_init_done(self):
        """Without the bus: wait for zeroize through the init_done net."""
        await self.wait_until(lambda: int(self.dut.init_done.value) == 1, 4 * self.nreg,
                              "zeroize to finish")

    async def reset(self, cycles=4):
        """Assert rst_ni (asynchronously, mid-cycle), release it, wait for zeroize."""
        await Timer(CLOCK_PS // 3, unit="ps")
        self.in_reset = True
        self.dut.rst_ni.value = 0
        self.queue.clear()
        self.presenting = None
        for op in self.outstanding:
            op.kind = "reset"
            op.done.set()
        self.outstanding.clear()
        self.dut.wb_cyc_i.value = 0
        self.dut.wb_stb_i.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await Timer(CLOCK_PS // 3, unit="ps")
        self.dut.rst_ni.value = 1
        # The reset synchronizer holds the block two more edges; stay off the bus.
        for _ in range(4):
            await RisingEdge(self.dut.clk_i)
        self.model.reset()
        self.irq_write_cycle = [-(10 ** 9)] * self.channels
        self.last_event = [self.cycle] * self.channels
        self.recent_retired.clear()
        self.irq_rise = [None] * self.channels
        self.in_reset = False
        if not self.drive_bus:
            await self.wait_init_done()
            return
        # Zeroize takes NREG cycles; INIT_STATUS is polled through the bus.
        for _ in range(2 * self.nreg // 16 + 40):
            op = await self.read(ivm.global_addr(ivm.G_INIT_STATUS), check=False)
            if op.kind == "ack" and op.data & 1:
                break
            await self.cycles(16)
        else:
            raise AssertionError("INIT_STATUS.DONE never read 1 after reset")
        # From here every read of INIT_STATUS is scoreboarded (model: 1).
        await self.cycles(2)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)
        self.raise_if_failed()

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        self.dut._log.error(self.errors[-1])

    def raise_if_failed(self):
        if self.errors:
            raise AssertionError("; ".join(self.errors[:5]))

    async def guarded(self, coro, max_cycles):
        """Run `coro` under a cycle watchdog."""
        try:
            result = await with_timeout(coro, max_cycles * CLOCK_PS, "ps")
        except Exception:
            self.raise_if_failed()
            raise
        self.raise_if_failed()
        return result

    # -- bus -------------------------------------------------------------------
    def submit(self, we, adr, dat=0, sel=0xFF, check=True):
        op = BusOp(we, adr, dat & ivm.WORD_MASK, sel)
        op.check = check
        self.queue.append(op)
        return op

    async def complete(self, op):
        await op.done.wait()
        # Responses are recorded in the read-only phase; leave it so the
        # caller may drive signals or flip stored bits.
        await NextTimeStep()
        self.raise_if_failed()
        return op

    async def read(self, adr, sel=0xFF, check=True):
        return await self.complete(self.submit(False, adr, 0, sel, check))

    async def write(self, adr, data, sel=0xFF, check=True):
        return await self.complete(self.submit(True, adr, data, sel, check))

    async def drain(self):
        """Wait until every submitted request has its response."""
        while self.queue or self.presenting or self.outstanding:
            await RisingEdge(self.dut.clk_i)
        self.raise_if_failed()

    def push_ops(self, chan, cmd):
        """Submit the two writes that push a command; returns the CMD_HI op."""
        self.submit(True, ivm.chan_addr(chan, ivm.CMD_LO), cmd & ivm.WORD_MASK)
        return self.submit(True, ivm.chan_addr(chan, ivm.CMD_HI), cmd >> 64)

    async def push(self, chan, cmd):
        return await self.complete(self.push_ops(chan, cmd))

    def _window_outstanding(self):
        return any(op.adr >= ivm.POOL_BASE for op in self.outstanding)

    def _sensitive(self, op):
        """Requests whose answer depends on recent retirements."""
        if op.adr >= ivm.POOL_BASE:
            return op.we
        if op.adr >= ivm.GLOBAL_BASE:
            return False
        offset = op.adr % ivm.CHAN_PAGE
        if op.we:
            return offset in (ivm.CMD_HI, ivm.IRQ_STATUS, ivm.CONTROL)
        return offset in (ivm.STATUS, ivm.ERR_DETAIL, ivm.IRQ_STATUS, ivm.RETIRED)

    def _can_present(self, op):
        """Hold back a request whose answer the model could not yet decide."""
        if not self._sensitive(op):
            return True
        # Present it only when it is accepted in the same cycle (no window
        # access ahead of it), so the decision below still holds at accept.
        if self._window_outstanding():
            return False
        mapped = self.model._decode_addr(op.adr)
        if mapped is None or op.sel != 0xFF:
            return True
        if mapped[0] == "pool":
            reg = mapped[1]
            for cycle, rng in self.recent_retired:
                if any(ivm.overlaps(r, (reg, reg)) for r in rng.values()):
                    return False
            return True
        chan, offset = mapped[1], mapped[2]
        settled = self.cycle - self.last_event[chan] > SETTLE
        ch = self.model.chan[chan]
        if op.we and offset == ivm.CMD_HI:
            level = len(ch.fifo)
            if level <= self.fifo_depth - 2:
                return True
            if level == self.fifo_depth - 1:
                return settled
            return ch.halted and settled
        if op.we and offset == ivm.IRQ_STATUS:
            return ch.quiescent() and settled
        return True

    def _predict(self, op):
        mapped = self.model._decode_addr(op.adr)
        if op.we:
            if mapped is not None and mapped[0] == "chan" and op.sel == 0xFF:
                chan, offset = mapped[1], mapped[2]
                ch = self.model.chan[chan]
                settled = self.cycle - self.last_event[chan] > SETTLE
                if offset == ivm.CMD_HI and len(ch.fifo) >= self.fifo_depth - 1 and not settled:
                    raise Inconclusive(f"{op}: FIFO level decided by a retirement in flight")
                if offset == ivm.CMD_HI and len(ch.fifo) >= self.fifo_depth and not ch.halted:
                    raise Inconclusive(f"{op}: push to a full FIFO of a running channel")
                if offset == ivm.IRQ_STATUS and not (ch.quiescent() and settled):
                    raise Inconclusive(f"{op}: IRQ clear racing a retirement")
            try:
                kind, _ = self.model.write(op.adr, op.dat, op.sel)
            except ivm.ModelUndetermined as exc:
                raise Inconclusive(f"{op}: {exc}") from exc
            return (kind, None, 0)
        kind, value, mask = self.model.expect_read(op.adr, op.sel)
        if kind == "ack" and mapped is not None and mapped[0] == "chan":
            if self.cycle - self.last_event[mapped[1]] <= SETTLE:
                mask = 0
        return (kind, value, mask)

    def _check_response(self, op):
        if not op.check or op.expect is None:
            return
        kind, value, mask = op.expect
        self.stats[f"{'write' if op.we else 'read'} {kind}"] += 1
        if kind == "ack" and not op.we and mask == ivm.FULL_MASK:
            self.stats["read fully checked"] += 1
        if op.kind != kind:
            self.fail(f"{op}: expected {kind.upper()}, got {op.kind.upper()}")
        elif kind == "ack" and not op.we and mask:
            if (op.data ^ value) & mask:
                self.fail(f"{op}: read 0x{op.data:016x}, model 0x{value:016x} "
                          f"(mask 0x{mask:016x}, diff 0x{(op.data ^ value) & mask:016x})")

    # -- the cycle loop ----------------------------------------------------------
    async def _cycle_loop(self):
        dut = self.dut
        clk = dut.clk_i
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            self._drive()
            await ReadOnly()
            if self.in_reset:
                continue
            try:
                self._sample()
            except Exception as exc:  # a scoreboard or model failure
                self.fail(f"{type(exc).__name__}: {exc}")

    def _drive(self):
        dut = self.dut
        if not self.drive_bus:
            return
        if self.drop_cyc_cycles:
            self.drop_cyc_cycles -= 1
            dut.wb_cyc_i.value = 0
            dut.wb_stb_i.value = 0
            return
        if self.presenting is None and self.queue and not self.in_reset:
            if self._can_present(self.queue[0]):
                self.presenting = self.queue.popleft()
                op = self.presenting
                dut.wb_we_i.value = int(op.we)
                dut.wb_adr_i.value = op.adr
                dut.wb_dat_i.value = op.dat
                dut.wb_sel_i.value = op.sel
        dut.wb_stb_i.value = int(self.presenting is not None)
        dut.wb_cyc_i.value = int(self.presenting is not None or bool(self.outstanding))

    def _sample(self):
        dut = self.dut
        cyc = self.cycle
        if not self.drive_bus:
            self._sample_events(cyc)
            return
        ack = int(dut.wb_ack_o.value)
        err = int(dut.wb_err_o.value)
        stall = int(dut.wb_stall_o.value)
        cyc_high = int(dut.wb_cyc_i.value)
        if self.outstanding and cyc - self.outstanding[0].accept_cycle > RESPONSE_LIMIT:
            op = self.outstanding.popleft()
            self.fail(f"{op}: no response {RESPONSE_LIMIT} cycles after accept")
            op.kind = "none"
            op.done.set()
        # 1. response to the oldest outstanding request
        if ack or err:
            if ack and err:
                self.fail("ACK and ERR in the same cycle")
            if not cyc_high:
                self.fail("response while CYC is low")
            elif not self.outstanding:
                self.fail("response without an outstanding request")
            else:
                op = self.outstanding.popleft()
                op.kind = "ack" if ack else "err"
                op.resp_cycle = cyc
                if ack and not op.we:
                    op.data = dut.wb_dat_o.value.to_unsigned()
                self._check_response(op)
                op.done.set()
        # 2. acceptance at the end of this cycle (the model sees it before
        #    this cycle's events, as the design does)
        if self.presenting is not None and not stall:
            op = self.presenting
            self.presenting = None
            op.accept_cycle = cyc
            if op.we and op.adr < ivm.GLOBAL_BASE and op.adr % ivm.CHAN_PAGE in (
                    ivm.IRQ_STATUS, ivm.IRQ_ENABLE, ivm.CONTROL):
                self.irq_write_cycle[op.adr // ivm.CHAN_PAGE] = cyc
            try:
                op.expect = self._predict(op)
            except Inconclusive as exc:
                self.fail(str(exc))
                op.expect = None
            self.outstanding.append(op)
        # 3. events
        self._sample_events(cyc)
        for hook in self.cycle_hooks:
            hook(cyc)

    def _sample_events(self, cyc):
        dut = self.dut
        while self.recent_retired and cyc - self.recent_retired[0][0] > SETTLE:
            self.recent_retired.popleft()
        if int(dut.sched_chk_valid.value) and int(dut.chk_sched_verdict.value) == CHK_START:
            chan = int(dut.sched_chk_chan.value)
            self.start_log.append((cyc, chan))
            self.last_event[chan] = cyc
            try:
                self.model.started(chan)
            except AssertionError as exc:
                self.fail(f"start on channel {chan}: {exc}")
        done = int(dut.sched_fe_done.value)
        error = int(dut.sched_fe_error.value)
        if done or error:
            for chan in range(self.channels):
                bit = 1 << chan
                if not (done | error) & bit:
                    continue
                if done & bit and error & bit:
                    self.fail(f"channel {chan}: DONE and ERROR together")
                seen = "error" if error & bit else "done"
                self.last_event[chan] = cyc
                ch = self.model.chan[chan]
                if ch.fifo:
                    self.recent_retired.append((cyc, ivm.ranges(ch.fifo[0][0], self.nreg)))
                try:
                    result = self.model.retired(chan)
                except AssertionError as exc:
                    self.fail(f"unexpected retirement: {exc}")
                    continue
                if result.kind != seen:
                    self.fail(f"channel {chan} tag 0x{result.tag:02x}: retired {seen}, model "
                              f"{result.kind} (err {result.err})")
                self.retire_log.append((cyc, chan, seen, result))
                for hook in self.retire_hooks:
                    hook(cyc, chan, result)
        irq = int(dut.irq_o.value)
        rising = irq & ~self.irq_prev
        self.irq_prev = irq
        for chan in range(self.channels):
            if rising >> chan & 1 and self.irq_rise[chan] is None:
                self.irq_rise[chan] = cyc
        if self.check_irq:
            for chan in range(self.channels):
                ch = self.model.chan[chan]
                if ch.quiescent() and cyc - self.last_event[chan] > SETTLE and \
                        cyc - self.last_irq_write(chan) > SETTLE:
                    if bool(irq >> chan & 1) != self.model.irq_expected(chan):
                        self.fail(f"irq_o[{chan}]={irq >> chan & 1}, model "
                                  f"{int(self.model.irq_expected(chan))}")
                        self.last_event[chan] = cyc  # report once per episode
            if not self.model.upsets_injected and int(dut.irq_fault_o.value):
                self.fail("irq_fault_o high without any injected fault")

    def last_irq_write(self, chan):
        """Cycle of the latest accepted write that can change chan's irq_o."""
        return self.irq_write_cycle[chan]

    # -- waiting -----------------------------------------------------------------
    async def wait_until(self, predicate, max_cycles, what):
        for _ in range(max_cycles):
            if predicate():
                self.raise_if_failed()
                return
            await RisingEdge(self.dut.clk_i)
        self.raise_if_failed()
        raise AssertionError(f"timed out after {max_cycles} cycles waiting for {what}; "
                             f"{self.describe_state()}")

    def describe_state(self):
        """The model's view of every channel, for a timeout message."""
        parts = []
        for number, ch in enumerate(self.model.chan):
            if not ch.fifo and not ch.halted:
                continue
            queued = []
            for cmd, ecc_err in ch.fifo:
                fields = ivm.decode(cmd)
                queued.append(f"{ivm.OP_NAMES.get(fields.opcode, fields.opcode)}"
                              f"{16 if fields.ew16 else 8} vd {fields.vd_head} vs1 "
                              f"{fields.vs1_head} vs2 {fields.vs2_head} n {fields.count} "
                              f"s {fields.scalar} tag 0x{fields.tag:02x}"
                              f"{' ecc' if ecc_err else ''}")
            state = "halted" if ch.halted else ("active" if ch.head_started else "waiting")
            parts.append(f"channel {number} {state}, last event at {self.last_event[number]}: "
                         + "; ".join(queued))
        return f"cycle {self.cycle}, " + (" | ".join(parts) if parts else "every channel idle")

    def settled(self):
        return (self.model.all_quiescent()
                and all(self.cycle - last > SETTLE for last in self.last_event)
                and not (self.queue or self.presenting or self.outstanding))

    async def wait_quiescent(self, max_cycles=200_000):
        await self.wait_until(self.settled, max_cycles, "every channel to go quiescent")

    async def wait_retired(self, chan, count, max_cycles=100_000):
        await self.wait_until(lambda: self.model.chan[chan].retired >= count, max_cycles,
                              f"channel {chan} to retire {count} commands")

    # -- backdoors ---------------------------------------------------------------
    def backdoor_word(self, reg):
        """(corrected data, corrected, uncorrectable) of a stored pool word."""
        codeword = sram_upset.read_word(self.wrap, reg)
        if codeword is None:
            raise AssertionError(f"pool word {reg} holds unknown bits")
        data, _, corrected, uncorrectable, _ = hsiao.decode(codeword)
        return data, corrected, uncorrectable

    def check_pool_backdoor(self):
        """Every pool word in the macros decodes to the model's value."""
        bad = []
        for reg in range(self.nreg):
            data, _, uncorrectable = self.backdoor_word(reg)
            self.stats["pool words compared"] += 1
            if uncorrectable:
                if reg not in self.model.poisoned:
                    bad.append(f"{reg}: uncorrectable")
                continue
            if reg in self.model.poisoned:
                bad.append(f"{reg}: model expects an uncorrectable word")
            elif data != self.model.pool[reg]:
                bad.append(f"{reg}: 0x{data:016x} != model 0x{self.model.pool[reg]:016x}")
        if bad:
            raise AssertionError(f"{len(bad)} pool words differ: " + "; ".join(bad[:8]))

    def flip_single(self, reg=None, bit=None):
        """One upset in a clean stored word (never a second one in the same word)."""
        for _ in range(64):
            target = self.rng.randrange(self.nreg) if reg is None else reg
            codeword = sram_upset.read_word(self.wrap, target)
            if codeword is None or hsiao.syndrome(codeword) != 0:
                if reg is not None:
                    return None
                continue
            sram_upset.flip_bit(self.wrap, target, self.rng.randrange(72) if bit is None else bit)
            self.model.note_upset()
            return target
        return None

    def flip_double(self, reg, bits=(3, 41)):
        for bit in bits:
            sram_upset.flip_bit(self.wrap, reg, bit)
        self.model.poison(reg)

    # -- whole-block checks ------------------------------------------------------
    def status_ops(self):
        """Submit reads of every register of every page (scoreboarded)."""
        ops = []
        for chan in range(self.channels):
            for offset in range(0, ivm.CHAN_LAST + 8, 8):
                ops.append(self.submit(False, ivm.chan_addr(chan, offset)))
        for offset in range(0, ivm.GLOBAL_LAST + 8, 8):
            ops.append(self.submit(False, ivm.global_addr(offset)))
        return ops

    async def check_everything(self, bus_pool=False):
        """Quiesce, then compare every register and every pool word."""
        await self.wait_quiescent()
        await self.cycles(SETTLE + 2)
        for op in self.status_ops():
            await self.complete(op)
        if bus_pool:
            for reg in range(self.nreg):
                self.submit(False, ivm.pool_addr(reg))
            await self.drain()
        self.check_pool_backdoor()

    async def load_pool(self, values):
        """Write {reg: word} through the pool window (model follows)."""
        for reg, word in values.items():
            self.submit(True, ivm.pool_addr(reg), word)
        await self.drain()

    async def set_windows(self, chan, rd, wr):
        self.submit(True, ivm.chan_addr(chan, ivm.RD_WINDOW), rd[0] | rd[1] << 32)
        self.submit(True, ivm.chan_addr(chan, ivm.WR_WINDOW), wr[0] | wr[1] << 32)
        await self.drain()

    def finish(self):
        self.raise_if_failed()
        self.dut._log.info(f"scoreboard: {dict(self.stats)}, {len(self.retire_log)} retirements "
                           f"checked, {self.cycle} cycles")
