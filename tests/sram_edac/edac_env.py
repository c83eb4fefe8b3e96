"""sram_edac test environment: clock and reset, a pipelined Wishbone master on
each port that scoreboards every response against sram_edac_model, the SRAM
model's protocol counters, a pin monitor and the SRAM backdoor.

cocotbext-wishbone's master keeps one request in flight; the masters here
present one request per cycle while STALL is low and match responses in
order, and the model is consulted in the cycle a request is accepted.
"""
import json
import os
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, NextTimeStep, ReadOnly, RisingEdge, Timer, with_timeout

import sram_edac_model as sem

CLOCK_PS = 13334               # 75 MHz
RESPONSE_LIMIT = 1000          # cycles any request may wait for its ACK or ERR
MODEL_W = 12                   # the SRAM model's physical address bits per bank
QUIET_CYCLES = 12              # all chip selects high this long: the pins are idle
PARAMS_ENV = "SRAM_EDAC_PARAMS"
# Debugging aid: SRAM_EDAC_TRACE=first:last logs the pins of those cycles.
TRACE = tuple(int(v) for v in os.environ["SRAM_EDAC_TRACE"].split(":")) \
    if os.environ.get("SRAM_EDAC_TRACE") else None
DEFAULT_PARAMS = {"ADDR_W": 19, "BANKS": 2, "WBUF_DEPTH": 2}

TARGETS_FILE = Path(os.environ.get("IV_BUILD_ROOT", Path(__file__).resolve().parents[2] / "build")
                    ) / "targets.txt"


def record_target(line):
    """Log a measured figure and keep it for `make test` to print at the end."""
    cocotb.log.info("target " + line)
    TARGETS_FILE.parent.mkdir(parents=True, exist_ok=True)
    with TARGETS_FILE.open("a") as handle:
        handle.write(line + "\n")


def runner_params():
    params = dict(DEFAULT_PARAMS)
    text = os.environ.get(PARAMS_ENV, "")
    if text.strip():
        params.update({k: int(v) for k, v in json.loads(text).items()})
    return params


class WbOp:
    def __init__(self, port, we, adr, dat, sel, gap=0, check=True):
        self.port = port
        self.we = we
        self.adr = adr
        self.dat = dat & sem.M32
        self.sel = sel
        self.gap = gap
        self.check = check
        self.immediate = False     # answered at decode (posted or refused)
        self.expect = None
        self.kind = None
        self.data = None
        self.accept_cycle = None
        self.resp_cycle = None
        self.done = Event()

    def __repr__(self):
        access = f"write 0x{self.dat:08x}" if self.we else "read"
        return f"{self.port} {access} @0x{self.adr:x} sel 0x{self.sel:x}"


class Master:
    """Pipelined Wishbone B4 master on the bench's `prefix`_* signals."""

    def __init__(self, env, prefix):
        self.env = env
        self.prefix = prefix
        dut = env.dut
        self.sig = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "cyc_i", "stb_i", "we_i", "adr_i", "dat_i", "sel_i", "dat_o", "ack_o", "err_o",
            "stall_o")}
        self.queue = deque()
        self.presenting = None
        self.outstanding = deque()
        self.last_resp_cycle = -10 ** 9
        self.history = []
        self.drop_cyc = 0

    def clear(self):
        for op in list(self.outstanding) + ([self.presenting] if self.presenting else []):
            op.kind = "reset"
            op.done.set()
        for op in self.queue:
            op.kind = "reset"
            op.done.set()
        self.queue.clear()
        self.presenting = None
        self.outstanding.clear()
        self.last_resp_cycle = -10 ** 9
        self.drop_cyc = 0

    def idle(self):
        return not (self.queue or self.presenting or self.outstanding)

    def drive(self):
        sig = self.sig
        if self.drop_cyc and self.presenting is None:
            # CYC low with responses outstanding: they are answered all the same.
            self.drop_cyc -= 1
            sig["stb_i"].value = 0
            sig["cyc_i"].value = 0
            return
        if self.presenting is None and self.queue:
            op = self.queue[0]
            if op.gap > 0:
                op.gap -= 1
            else:
                self.presenting = self.queue.popleft()
                sig["we_i"].value = int(op.we)
                sig["adr_i"].value = op.adr
                sig["dat_i"].value = op.dat
                sig["sel_i"].value = op.sel
        sig["stb_i"].value = int(self.presenting is not None)
        sig["cyc_i"].value = int(self.presenting is not None or bool(self.outstanding))

    def sample(self, cycle):
        env = self.env
        sig = self.sig
        ack = int(sig["ack_o"].value)
        err = int(sig["err_o"].value)
        if self.outstanding and cycle - self.outstanding[0].accept_cycle > RESPONSE_LIMIT:
            op = self.outstanding.popleft()
            env.fail(f"{op}: no response {RESPONSE_LIMIT} cycles after acceptance")
            op.kind = "none"
            op.done.set()
        if ack or err:
            if ack and err:
                env.fail(f"{self.prefix}: ACK and ERR in one cycle")
            if not self.outstanding:
                env.fail(f"{self.prefix}: response without an outstanding request")
            else:
                op = self.outstanding.popleft()
                op.kind = "ack" if ack else "err"
                op.resp_cycle = cycle
                op.data = int(sig["dat_o"].value)
                env.check_response(op, self.last_resp_cycle)
                self.last_resp_cycle = cycle
                op.done.set()
        if self.presenting is not None and not int(sig["stall_o"].value):
            op = self.presenting
            self.presenting = None
            op.accept_cycle = cycle
            env.predict(op)
            self.outstanding.append(op)
            self.history.append(op)


class EdacEnv:
    def __init__(self, dut, seed=1):
        params = runner_params()
        self.dut = dut
        self.rng = random.Random(seed)
        self.addr_w = params["ADDR_W"]
        self.banks = params["BANKS"]
        self.depth = params["WBUF_DEPTH"]
        self.phys_w = min(self.addr_w, MODEL_W)
        self.model = sem.EdacModel(self.addr_w, self.banks, self.depth)
        self.mem = Master(self, "mem")
        self.reg = Master(self, "reg")
        self.cycle = 0
        self.errors = []
        self.in_reset = True
        self.quiet = 0
        self.timing = dict(sem.RESET_TIMING)
        self.cycle_hooks = []
        self.check_immediate = True
        self.tmr_flipping = False      # a test flips TMR copies: TMR_MISMATCH moves
        # A diagnostic arm was set since the memory side was last quiet: the
        # model takes it at acceptance, the design at the pins, so the masks
        # must not change until then.
        self.diag_armed = False

    powered_up = False
    reset_seen = False

    def power_up(self):
        rng = random.Random(self.rng.getrandbits(32))
        tag_bits = max(1, self.addr_w - self.phys_w)
        for index in range(self.banks << self.phys_w):
            self.dut.u_sram.mem_q[index].value = rng.getrandbits(39)
            self.dut.u_sram.tag_q[index].value = rng.getrandbits(tag_bits)

    def params_text(self):
        return f"ADDR_W={self.addr_w} BANKS={self.banks} WBUF_DEPTH={self.depth}"

    # -- set-up ----------------------------------------------------------------
    async def start(self):
        dut = self.dut
        for prefix in ("mem", "reg"):
            for name, value in (("cyc_i", 0), ("stb_i", 0), ("we_i", 0), ("adr_i", 0),
                                ("dat_i", 0), ("sel_i", 0xF)):
                getattr(dut, f"{prefix}_{name}").value = Immediate(value)
        dut.rst_ni.value = Immediate(0)
        dut.chk_en_i.value = Immediate(0)
        dut.chk_exact_i.value = Immediate(1)
        dut.chk_clr_i.value = Immediate(1)
        self.set_limits(sem.RESET_TIMING)
        if not EdacEnv.powered_up:
            # Power-up contents of the SRAM: Verilator gives every word of an
            # unpacked array one random value, so the bench draws them.
            self.power_up()
            EdacEnv.powered_up = True
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
        cocotb.start_soon(self._cycle_loop())
        await self.guarded(self.reset(), 200)
        dut.chk_clr_i.value = 0
        params = await self.reg_read(sem.PARAMS)
        if params.kind != "ack" or params.data != self.model.params_word():
            raise AssertionError(f"PARAMS {params.kind} 0x{params.data or 0:08x}: the bench is "
                                 f"built for 0x{self.model.params_word():08x}")

    def set_limits(self, timing):
        dut = self.dut
        for name in ("setup", "rdwait", "wrwidth", "hold", "ta_rw", "ta_bank"):
            getattr(dut, f"chk_{name}_i").value = timing[name]

    async def reset(self, cycles=3):
        """Assert rst_ni mid-cycle, release it mid-cycle, let the synchronizer
        release the block; the SRAM checks are off meanwhile."""
        await self.pulse_reset(cycles)
        for _ in range(3):
            await RisingEdge(self.dut.clk_i)
        self.resync_after_reset()
        await RisingEdge(self.dut.clk_i)
        self.dut.chk_en_i.value = 1

    async def pulse_reset(self, cycles):
        """rst_ni low from a third of a cycle from now until a third of a
        cycle after the `cycles`-th clock edge; the SRAM checks go off, the
        masters drop their requests, the pins are checked in reset."""
        await Timer(CLOCK_PS // 3, unit="ps")
        self.in_reset = True
        self.dut.chk_en_i.value = 0
        self.dut.rst_ni.value = 0
        self.mem.clear()
        self.reg.clear()
        for prefix in ("mem", "reg"):
            getattr(self.dut, f"{prefix}_cyc_i").value = 0
            getattr(self.dut, f"{prefix}_stb_i").value = 0
        await Timer(CLOCK_PS // 3, unit="ps")
        # At time zero rst_ni may start low without a falling edge: the
        # asynchronous reset then acts at the first clock edge.
        if EdacEnv.reset_seen:
            self.check_reset_pins(strobes_only=True)
        EdacEnv.reset_seen = True
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
            await Timer(1, unit="ps")
            self.check_reset_pins()
        await Timer(CLOCK_PS // 3, unit="ps")
        self.dut.rst_ni.value = 1

    def resync_after_reset(self):
        """The model and the limits at their reset state; the masters run."""
        self.model.reset()
        self.timing = dict(sem.RESET_TIMING)
        self.set_limits(self.timing)
        self.in_reset = False

    def trace_pins(self):
        u = self.dut.u_dut
        names = ("sram_ce_n_o", "sram_oe_n_o", "sram_we_n_o", "sram_dq_oe_o", "sram_addr_o",
                 "sram_dq_o")
        values = " ".join(f"{n[5:-2]}={int(getattr(u, n).value):x}" for n in names)
        self.dut._log.info(f"pins {self.cycle}: {values} viol="
                           f"{int(self.dut.chk_violations_o.value)} timing={self.timing}")

    def check_reset_pins(self, strobes_only=False):
        """The strobes and output enables go inactive as reset asserts; the
        address, chip selects and data follow at the next clock edge."""
        u = self.dut.u_dut
        expected = {"sram_oe_n_o": 1, "sram_we_n_o": 1, "sram_dq_oe_o": 0, "sram_cb_oe_o": 0}
        if not strobes_only:
            expected.update({"sram_ce_n_o": (1 << self.banks) - 1, "sram_addr_o": 0,
                             "sram_dq_o": 0, "sram_cb_o": 0})
        for name, value in expected.items():
            got = int(getattr(u, name).value)
            if got != value:
                self.fail(f"in reset: {name} = 0x{got:x}, expected 0x{value:x}")

    # -- plumbing ----------------------------------------------------------------
    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        self.dut._log.error(self.errors[-1])

    def raise_if_failed(self):
        if self.errors:
            raise AssertionError("; ".join(self.errors[:6]))

    async def guarded(self, coro, max_cycles):
        try:
            result = await with_timeout(coro, max_cycles * CLOCK_PS, "ps")
        except Exception:
            self.raise_if_failed()
            raise
        self.raise_if_failed()
        return result

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)
        self.raise_if_failed()

    async def _cycle_loop(self):
        clk = self.dut.clk_i
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            if not self.in_reset:
                self.mem.drive()
                self.reg.drive()
            await ReadOnly()
            if self.in_reset:
                continue
            try:
                # A register write loads at its accepting edge: a memory
                # request accepted in the same cycle still sees the old value.
                self.mem.sample(self.cycle)
                self.reg.sample(self.cycle)
                ce_n = int(self.dut.u_dut.sram_ce_n_o.value)
                self.quiet = self.quiet + 1 if ce_n == (1 << self.banks) - 1 else 0
                # The queue is full only while requests are unanswered or
                # have not reached the pins.
                if (int(self.dut.mem_stall_o.value) and not self.mem.outstanding
                        and self.quiet > QUIET_CYCLES):
                    self.fail("mem_stall_o high with the queue empty and the pins idle")
                if len(self.mem.outstanding) > self.depth:
                    self.fail(f"{len(self.mem.outstanding)} memory requests unanswered, "
                              f"more than WBUF_DEPTH {self.depth}")
                for hook in self.cycle_hooks:
                    hook(self.cycle)
                if TRACE and TRACE[0] <= self.cycle <= TRACE[1]:
                    self.trace_pins()
            except Exception as exc:
                self.fail(f"{type(exc).__name__}: {exc}")

    # -- prediction and checks -----------------------------------------------------
    def predict(self, op):
        model = self.model
        try:
            if op.port == "mem":
                mapped = model.mapped(op.adr)
                refused = not mapped or (op.we and model.protected(op.adr))
                op.immediate = refused or (op.we and op.sel in (0, 0xF))
                op.expect = model.mem_request(op.we, op.adr, op.dat, op.sel)
            else:
                if op.we and op.adr == sem.DIAG_CTRL and op.dat & 3:
                    self.diag_armed = True
                op.expect = model.reg_request(op.we, op.adr, op.dat, op.sel)
        except KeyError as exc:
            self.fail(f"{op}: {exc}")

    def check_response(self, op, previous_resp):
        if op.port == "reg":
            if op.resp_cycle != op.accept_cycle + 1:
                self.fail(f"{op}: answered {op.resp_cycle - op.accept_cycle} cycles after "
                          "acceptance, expected 1")
        elif op.immediate and self.check_immediate:
            due = max(op.accept_cycle + 1, previous_resp + 1)
            if op.resp_cycle != due:
                self.fail(f"{op}: answered at cycle {op.resp_cycle} (accepted "
                          f"{op.accept_cycle}), expected {due}")
        if not op.check or op.expect is None:
            return
        kind, value = op.expect
        if op.kind != kind:
            name = sem.REG_NAMES.get(op.adr, "") if op.port == "reg" else ""
            self.fail(f"{op} {name}: expected {kind.upper()}, got {op.kind.upper()}")
            return
        expected = value if (kind == "ack" and (op.port == "reg" or not op.we)) else 0
        if op.port == "reg" and (op.we or kind == "err"):
            return
        if op.data != expected:
            name = sem.REG_NAMES.get(op.adr, "") if op.port == "reg" else ""
            self.fail(f"{op} {name} {kind}: data 0x{op.data:08x}, expected 0x{expected:08x}")

    # -- bus helpers -------------------------------------------------------------
    def submit(self, port, we, adr, dat=0, sel=0xF, gap=0, check=True):
        op = WbOp(port, we, adr, dat, sel, gap, check)
        (self.mem if port == "mem" else self.reg).queue.append(op)
        return op

    async def complete(self, op):
        await op.done.wait()
        await NextTimeStep()
        self.raise_if_failed()
        return op

    async def reg_read(self, adr, sel=0xF, check=True):
        return await self.complete(self.submit("reg", False, adr, 0, sel, check=check))

    async def reg_write(self, adr, dat, sel=0xF, check=True):
        return await self.complete(self.submit("reg", True, adr, dat, sel, check=check))

    async def mem_read(self, adr, sel=0xF):
        return await self.complete(self.submit("mem", False, adr, 0, sel))

    async def mem_write(self, adr, dat, sel=0xF):
        return await self.complete(self.submit("mem", True, adr, dat, sel))

    async def drain(self):
        while not (self.mem.idle() and self.reg.idle()):
            await RisingEdge(self.dut.clk_i)
        self.raise_if_failed()

    async def quiesce(self):
        """Every request answered and the pins idle: the write-backs and
        posted writes have reached the SRAM and every event is logged."""
        await self.drain()
        while self.quiet < QUIET_CYCLES:
            await RisingEdge(self.dut.clk_i)
        self.diag_armed = self.model.xor_arm or self.model.ovr_arm
        await NextTimeStep()
        self.raise_if_failed()

    def change_timing_in_flight(self, timing):
        """A TIMING write issued during traffic: until the next set_timing
        the SRAM checks use the looser of the old and new limits (operations
        in flight keep their own snapshot)."""
        op = self.submit("reg", True, sem.TIMING, sem.timing_word(timing))
        self.dut.chk_exact_i.value = 0
        self.set_limits({name: min(self.timing[name], timing[name]) for name in timing})
        self.timing = {name: min(self.timing[name], timing[name]) for name in timing}
        return op

    async def set_timing(self, timing):
        await self.quiesce()
        op = await self.reg_write(sem.TIMING, sem.timing_word(timing))
        assert op.kind == "ack", f"TIMING write {timing}: {op.kind}"
        self.timing = dict(timing)
        self.set_limits(timing)
        self.dut.chk_exact_i.value = 1

    # -- addresses and the backdoor ------------------------------------------------
    def word(self, bank, index):
        """Word address of bank `bank`, physical word `index` of the SRAM
        model; folded banks get fixed upper address bits per 64-word block."""
        high = 0
        if self.addr_w > self.phys_w:
            bits = self.addr_w - self.phys_w
            high = ((index >> 6) * 0x9E37 + bank * 0x2B5 + 0x155) % (1 << bits)
        return bank << self.addr_w | high << self.phys_w | index

    def _index(self, adr):
        bank = adr >> self.addr_w
        return bank << self.phys_w | (adr & ((1 << self.phys_w) - 1))

    def _tag(self, adr):
        return (adr & ((1 << self.addr_w) - 1)) >> self.phys_w

    def backdoor_read(self, adr):
        return int(self.dut.u_sram.mem_q[self._index(adr)].value)

    def backdoor_write(self, adr, codeword):
        index = self._index(adr)
        self.dut.u_sram.mem_q[index].value = codeword
        if self.addr_w > self.phys_w:
            self.dut.u_sram.tag_q[index].value = self._tag(adr)

    def claim(self, adr):
        """Make a never-written word of a folded bank readable (its power-up
        contents stay)."""
        if self.addr_w > self.phys_w:
            self.dut.u_sram.tag_q[self._index(adr)].value = self._tag(adr)

    def flip(self, adr, mask):
        """Flip stored bits of a word, in the SRAM and in the model."""
        self.backdoor_write(adr, self.backdoor_read(adr) ^ mask)
        self.model.mem[adr] ^= mask

    def check_memory(self, addresses=None):
        for adr in sorted(addresses if addresses is not None else self.model.mem):
            got = self.backdoor_read(adr)
            want = self.model.mem[adr]
            if got != want:
                recent = [f"{op} accepted {op.accept_cycle} answered {op.resp_cycle} {op.kind}"
                          for op in self.mem.history if op.adr == adr][-6:]
                self.fail(f"SRAM word 0x{adr:x}: 0x{got:010x}, model 0x{want:010x}; "
                          f"requests to it: {recent}")
            if self.addr_w > self.phys_w:
                tag = int(self.dut.u_sram.tag_q[self._index(adr)].value)
                if tag != self._tag(adr):
                    self.fail(f"SRAM word 0x{adr:x} stored under tag 0x{tag:x}")
        self.raise_if_failed()

    def check_protocol(self):
        count = int(self.dut.chk_violations_o.value)
        if count:
            kinds = int(self.dut.chk_violation_kinds_o.value)
            self.fail(f"SRAM model: {count} protocol violations, kinds 0x{kinds:04x}")
        self.raise_if_failed()

    async def check_registers(self, offsets=None):
        """Read registers (all by default) and the interrupt outputs against
        the model; call with the memory side quiet."""
        for offset in offsets if offsets is not None else sorted(sem.REG_NAMES):
            self.submit("reg", False, offset)
        await self.drain()
        await self.cycles(2)
        await ReadOnly()
        corr, uncorr = self.model.irq_outputs()
        got = (int(self.dut.irq_corr_o.value), int(self.dut.irq_uncorr_o.value))
        if got != (corr, uncorr):
            self.fail(f"irq_corr_o/irq_uncorr_o {got}, model {(corr, uncorr)}")
        await NextTimeStep()
        self.raise_if_failed()

    async def checkpoint(self):
        await self.quiesce()
        await self.check_registers()
        self.check_memory()
        self.check_protocol()

    async def fill(self, addresses, rng):
        for adr in addresses:
            self.submit("mem", True, adr, rng.getrandbits(32))
        await self.quiesce()
