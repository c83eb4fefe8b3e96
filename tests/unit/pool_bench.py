"""Shared cocotb pieces for the pool unit tests: a reference scoreboard of the
pool (iv_pool) and a driver for the pool subsystem bench (pool_subsys_bench).

Reference behaviour (the specification's pool port and SECDED sections, the
iv_pool interface): a read granted in cycle t is answered in t+3 with the
word as stored at t, decoded by the Hsiao code (tests/model/hsiao.py), with
the grant's source, address and tag, and `stale` set when a write to the
same address was granted in t+1 or t+2; the read's source and tag are shown
on the decode-stage outputs in t+2; a write is stored at the end of its grant
cycle and gets no response.
"""
from collections import deque
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import sram_upset
from model import hsiao
from pool_types import (NUM_SRC, POOL_GRANT, POOL_REQ, POOL_RSP, SRC_BUS, SRC_CMD, SRC_NAMES,
                        SRC_WQ, check_width)

CLOCK_NS = 10
READ_LATENCY = 3


async def cycle_watchdog(dut, max_cycles):
    for _ in range(max_cycles):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: test still running after {max_cycles} cycles")


class PoolScoreboard:
    """Predicts every pool response from the granted accesses and the stored
    words, and checks the response seen in each cycle."""

    def __init__(self, log, wrap):
        self.log = log
        self.wrap = wrap
        self.memory = {}  # addr -> stored 72-bit word (absent: unknown)
        self.pending = {}  # response cycle -> expected fields
        self.writes = {}  # cycle -> set of written addresses
        self.responses = 0
        self.decodes = 0
        self.corrected = 0
        self.uncorrectable = 0
        self.stale = 0

    def clear_pending(self):
        """Reset: reads in flight are lost."""
        self.pending.clear()
        self.writes.clear()

    def backdoor_write(self, addr, word):
        sram_upset.write_word(self.wrap, addr, word)
        self.memory[addr] = word

    def backdoor_flip(self, addr, bit):
        self.memory[addr] = sram_upset.flip_bit(self.wrap, addr, bit)

    def observe(self, cycle, grant, rsp):
        """`grant` and `rsp` are the unpacked port grant and pool response of
        `cycle`, sampled before the clock edge that ends it."""
        self.check_response(cycle, rsp)
        if grant.valid:
            if grant.we:
                self.memory[grant.addr] = grant.wdata
                self.writes.setdefault(cycle, set()).add(grant.addr)
            else:
                self.pending[cycle + READ_LATENCY] = SimpleNamespace(
                    grant_cycle=cycle, src=grant.src, addr=grant.addr, tag=grant.tag,
                    word=self.memory.get(grant.addr))
        self.writes.pop(cycle - READ_LATENCY, None)

    def check_decode(self, cycle, valid, src, tag):
        """The decode-stage outputs of `cycle` show the read whose response
        is due in the next cycle."""
        expected = self.pending.get(cycle + 1)
        where = f"cycle {cycle}"
        if expected is None:
            assert not valid, f"{where}: decode stage valid without a read granted 2 cycles before"
            return
        read = f"{where}: read of {expected.addr} granted in {expected.grant_cycle}"
        assert valid, f"{read}: not in the decode stage in t+2"
        assert src == expected.src, f"{read}: decode-stage src {src}"
        # The tag is meaningful for command reads only.
        assert expected.src != SRC_CMD or tag == expected.tag, (
            f"{read}: decode-stage tag {tag:#x}, granted {expected.tag:#x}")
        self.decodes += 1

    def check_response(self, cycle, rsp):
        expected = self.pending.pop(cycle, None)
        where = f"cycle {cycle}"
        if expected is None:
            assert not rsp.valid, f"{where}: pool response {rsp} without a read granted 3 cycles before"
            return
        read = f"{where}: read of {expected.addr} ({SRC_NAMES[expected.src]}) granted in {expected.grant_cycle}"
        assert rsp.valid, f"{read}: no response in t+3"
        assert (rsp.src, rsp.addr) == (expected.src, expected.addr), (
            f"{read}: response src {rsp.src} addr {rsp.addr}")
        # The tag is meaningful for command reads only.
        assert expected.src != SRC_CMD or rsp.tag == expected.tag, (
            f"{read}: response tag {rsp.tag:#x}, granted {expected.tag:#x}")
        later_writes = set()
        for offset in (1, 2):
            later_writes |= self.writes.get(expected.grant_cycle + offset, set())
        stale = expected.addr in later_writes
        assert rsp.stale == stale, f"{read}: stale={rsp.stale}, expected {int(stale)}"
        self.responses += 1
        self.stale += stale
        if expected.word is None:
            return  # never written: the data is unknown
        data, codeword, corrected, uncorrectable, syndrome = hsiao.decode(expected.word)
        assert (rsp.corrected, rsp.uncorrectable) == (corrected, uncorrectable), (
            f"{read}: stored {expected.word:#020x}: corrected={rsp.corrected} "
            f"uncorrectable={rsp.uncorrectable}, model {int(corrected)}/{int(uncorrectable)}")
        assert rsp.syndrome == syndrome, (
            f"{read}: syndrome {rsp.syndrome:#04x}, model {syndrome:#04x}")
        if not uncorrectable:
            assert rsp.data == data and rsp.codeword == codeword, (
                f"{read}: data {rsp.data:#018x} codeword {rsp.codeword:#020x}, model "
                f"{data:#018x} {codeword:#020x}")
        self.corrected += corrected
        self.uncorrectable += uncorrectable

    def idle(self):
        return not self.pending

    def check_memory(self, addresses=None):
        """The macro models hold exactly the words the scoreboard expects."""
        for addr in (addresses if addresses is not None else sorted(self.memory)):
            stored = sram_upset.read_word(self.wrap, addr)
            assert stored == self.memory.get(addr), (
                f"pool word {addr}: macro holds {stored if stored is None else hex(stored)}, "
                f"expected {self.memory.get(addr)}")


class SubsysBench:
    """Drives pool_subsys_bench: the testbench's write queue, bus window and
    command-read requesters are request queues whose head is offered every
    cycle until granted; every cycle is sampled and checked by the pool
    scoreboard."""

    EXTERNAL = {SRC_WQ: "wq", SRC_BUS: "fe", SRC_CMD: "seq"}

    def __init__(self, dut, max_cycles):
        self.dut = dut
        self.max_cycles = max_cycles
        self.wrap = dut.u_pool.u_sram
        self.nreg = int(dut.NREG.value)
        self.scrub_interval = int(dut.SCRUB_INTERVAL.value)
        self.queues = {src: deque() for src in self.EXTERNAL}
        self.refill = {}  # src -> callable giving the next request when the queue is empty
        self.cycle = 0
        self.board = PoolScoreboard(dut._log, self.wrap)
        self.listeners = []
        self.grant_counts = [0] * NUM_SRC
        self.sample = None
        check_width(dut.arb_pool_grant_o, POOL_GRANT)
        check_width(dut.pool_rsp_o, POOL_RSP)
        check_width(dut.wq_arb_req_i, POOL_REQ)

    async def start(self, scrub_enable=1):
        dut = self.dut
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(cycle_watchdog(dut, self.max_cycles))
        dut.fe_scrub_enable_i.value = scrub_enable
        for name in self.EXTERNAL.values():
            getattr(dut, f"{name}_arb_valid_i").value = 0
            getattr(dut, f"{name}_arb_req_i").value = 0
        await self.reset()

    async def reset(self, cycles=3, keep_requests=False):
        """Assert rst_ni for `cycles` cycles (asynchronously, mid-cycle)."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        if not keep_requests:
            for queue in self.queues.values():
                queue.clear()
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.board.clear_pending()

    async def step(self):
        """One cycle: offer the requests, sample everything before the clock
        edge, retire granted requests. Starts and ends at a falling edge."""
        dut = self.dut
        for src, name in self.EXTERNAL.items():
            queue = self.queues[src]
            if not queue and src in self.refill:
                request = self.refill[src]()
                if request is not None:
                    queue.append(request)
            getattr(dut, f"{name}_arb_valid_i").value = int(bool(queue))
            if queue:
                getattr(dut, f"{name}_arb_req_i").value = queue[0]
        await ReadOnly()
        sample = SimpleNamespace(
            cycle=self.cycle,
            valid=dut.src_arb_valid_o.value.to_unsigned(),
            grant=dut.arb_src_grant_o.value.to_unsigned(),
            port=POOL_GRANT.unpack(dut.arb_pool_grant_o.value.to_unsigned()),
            rsp=POOL_RSP.unpack(dut.pool_rsp_o.value.to_unsigned()),
            init_done=int(dut.init_done_o.value),
            scrub_due=int(dut.scrub_due_o.value),
            writeback=int(dut.fix_fe_writeback_o.value),
            drop=int(dut.fix_fe_drop_o.value),
        )
        self.sample = sample
        assert sample.grant & (sample.grant - 1) == 0, f"cycle {self.cycle}: grants {sample.grant:06b}"
        if sample.grant:
            src = sample.grant.bit_length() - 1
            self.grant_counts[src] += 1
            assert sample.port.valid and sample.port.src == src
            if src in self.queues:
                request = POOL_REQ.unpack(self.queues[src].popleft())
                assert (sample.port.we, sample.port.addr, sample.port.wdata) == (
                    request.we, request.addr, request.wdata), (
                    f"cycle {self.cycle}: granted access differs from the {SRC_NAMES[src]} request")
        else:
            assert not sample.port.valid
        self.board.observe(self.cycle, sample.port, sample.rsp)
        for listener in self.listeners:
            listener(sample)
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        return sample

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            sample = await self.step()
            if condition(sample):
                return sample
        raise AssertionError(f"{what} not seen within {limit} cycles")

    async def wait_init(self):
        return await self.run_until(lambda sample: sample.init_done, self.nreg + 50, "init_done")

    async def quiesce(self, extra=8):
        """Stop the testbench's requesters and let every access complete."""
        saved = dict(self.refill)
        self.refill.clear()
        await self.run_until(lambda sample: not any(self.queues.values()), 10000,
                             "testbench queues drained")
        for _ in range(extra):
            await self.step()
        await self.run_until(lambda sample: self.board.idle() and not (sample.valid & 0b11), 10000,
                             "pool idle")
        self.refill.update(saved)

    def read(self, src, addr, tag=0):
        self.queues[src].append(POOL_REQ.pack(we=0, addr=addr, tag=tag))

    def write(self, src, addr, word):
        self.queues[src].append(POOL_REQ.pack(we=1, addr=addr, wdata=word))
