"""cocotb tests of iv_fix_queue, driven directly: the testbench plays the pool
(responses) and the port arbiter (grants).

Reference (the specification's fix queue section and the unit interface): a
response enqueues (address, corrected codeword) when valid, corrected, not
uncorrectable, not stale, and no write to its address is granted in the same
cycle; a queued entry is dropped by any later write grant to its address;
a full queue drops the new entry and pulses fix_fe_drop_o; the head is
offered from flops in the cycle after it is enqueued and leaves on its own
grant, pulsing fix_fe_writeback_o.
"""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model import hsiao
from pool_types import (POOL_GRANT, POOL_REQ, POOL_RSP, SRC_BUS, SRC_CMD, SRC_FIX, SRC_INIT,
                        SRC_SCRUB, SRC_WQ, check_width)

CLOCK_NS = 10
MAX_CYCLES = 30000
FIX_DEPTH = 4
READ_SOURCES = (SRC_SCRUB, SRC_BUS, SRC_CMD)
# Pulses may be registered: the DUT's count may trail the model's by this much.
PULSE_LAG = 1


def watchdog():
    return {"timeout_time": MAX_CYCLES * CLOCK_NS, "timeout_unit": "ns"}


async def cycle_watchdog(dut):
    for _ in range(MAX_CYCLES):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: test still running after {MAX_CYCLES} cycles")


def correctable_rsp(addr, data, src=SRC_CMD):
    codeword = hsiao.encode(data)
    return POOL_RSP.pack(valid=1, src=src, addr=addr, data=data, codeword=codeword, corrected=1,
                         syndrome=hsiao.COLUMNS[3])


def write_grant(addr, src=SRC_WQ, wdata=0):
    return POOL_GRANT.pack(valid=1, src=src, we=1, addr=addr, wdata=wdata)


def read_grant(addr, src=SRC_CMD):
    return POOL_GRANT.pack(valid=1, src=src, we=0, addr=addr)


OWN = "own"  # grant the fix queue's current request


class FixBench:
    def __init__(self, dut):
        self.dut = dut
        self.model = deque()  # (addr, codeword)
        self.model_writebacks = 0
        self.model_drops = 0
        self.dut_writebacks = 0
        self.dut_drops = 0
        self.cycles = 0
        self.stale_drops = 0
        self.written_back = []  # (addr, codeword) granted, in order
        self.last_write = {}  # addr -> cycle of its last write grant
        check_width(dut.pool_fix_rsp_i, POOL_RSP)
        check_width(dut.arb_fix_grant_i, POOL_GRANT)
        check_width(dut.fix_arb_req_o, POOL_REQ)

    async def start(self):
        dut = self.dut
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(cycle_watchdog(dut))
        dut.pool_fix_rsp_i.value = 0
        dut.arb_fix_grant_i.value = 0
        await self.reset()

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.model.clear()
        self.last_write.clear()
        await FallingEdge(dut.clk_i)
        self.check_request()

    def request(self):
        valid = bool(self.dut.fix_arb_valid_o.value)
        return valid, POOL_REQ.unpack(self.dut.fix_arb_req_o.value.to_unsigned())

    def check_request(self):
        valid, request = self.request()
        where = f"cycle {self.cycles}"
        assert valid == bool(self.model), (
            f"{where}: fix_arb_valid_o={int(valid)}, model holds {len(self.model)} entries")
        if valid:
            addr, codeword = self.model[0]
            assert request.we == 1, f"{where}: fix request is not a write"
            assert (request.addr, request.wdata) == (addr, codeword), (
                f"{where}: fix request addr {request.addr} word {request.wdata:#020x}, "
                f"model head addr {addr} word {codeword:#020x}")

    async def cycle(self, rsp=0, grant=0):
        """One clock cycle with these inputs (packed ints, or OWN for the
        grant); called at a falling edge, returns at the next one."""
        dut = self.dut
        if grant == OWN:
            valid, request = self.request()
            assert valid, "test error: OWN grant without a request"
            grant = POOL_GRANT.pack(valid=1, src=SRC_FIX, we=1, addr=request.addr,
                                    wdata=request.wdata, tag=request.tag)
        rsp = self.with_stale_flag(rsp)
        granted = POOL_GRANT.unpack(grant)
        if granted.valid and granted.we:
            self.last_write[granted.addr] = self.cycles
        dut.pool_fix_rsp_i.value = rsp
        dut.arb_fix_grant_i.value = grant
        await ReadOnly()
        self.count_pulses()
        self.advance_model(POOL_RSP.unpack(rsp), POOL_GRANT.unpack(grant))
        await FallingEdge(dut.clk_i)
        self.cycles += 1
        self.check_request()
        self.check_counts(exact=False)

    def with_stale_flag(self, rsp):
        """Set the stale flag as the pool does: a write to the address was
        granted one or two cycles before the response (while the read was in
        flight)."""
        fields = POOL_RSP.unpack(rsp)
        if not fields.valid:
            return rsp
        fields.stale = int(1 <= self.cycles - self.last_write.get(fields.addr, -100) <= 2)
        return POOL_RSP.pack(**vars(fields))

    def count_pulses(self):
        self.dut_writebacks += int(self.dut.fix_fe_writeback_o.value)
        self.dut_drops += int(self.dut.fix_fe_drop_o.value)

    def advance_model(self, rsp, grant):
        granted_write = grant.valid and grant.we
        if grant.valid and grant.src == SRC_FIX:
            assert self.model, "test error: fix grant with an empty model queue"
            self.written_back.append(self.model.popleft())
            self.model_writebacks += 1
        if granted_write:
            kept = deque(entry for entry in self.model if entry[0] != grant.addr)
            self.stale_drops += len(self.model) - len(kept)
            self.model = kept
        if rsp.valid and rsp.corrected and not rsp.uncorrectable and not rsp.stale \
                and not (granted_write and grant.addr == rsp.addr):
            if len(self.model) >= FIX_DEPTH:
                self.model_drops += 1
            else:
                self.model.append((rsp.addr, rsp.codeword))

    def check_counts(self, exact):
        where = f"cycle {self.cycles}"
        for name, model_count, dut_count in (("write-back", self.model_writebacks, self.dut_writebacks),
                                             ("full drop", self.model_drops, self.dut_drops)):
            lag = model_count - dut_count
            allowed = (0,) if exact else tuple(range(PULSE_LAG + 1))
            assert lag in allowed, f"{where}: {name} pulses {dut_count}, model {model_count}"

    async def settle(self, cycles=2):
        """Idle cycles, then the pulse counts must match exactly."""
        for _ in range(cycles):
            await self.cycle()
        self.check_counts(exact=True)

    async def drain(self):
        while self.model:
            await self.cycle(grant=OWN)
        await self.settle()


@cocotb.test(**watchdog())
async def normal_write_back(dut):
    """A correctable read is offered from the next cycle with its corrected
    codeword and leaves on its grant with one write-back pulse; clean,
    uncorrectable, stale and invalid responses queue nothing."""
    bench = FixBench(dut)
    await bench.start()
    rng = random.Random(1)
    data = rng.getrandbits(64)
    await bench.cycle(rsp=correctable_rsp(17, data))
    valid, request = bench.request()
    assert valid and request.addr == 17 and request.wdata == hsiao.encode(data)
    # Not granted: the request holds.
    for _ in range(3):
        await bench.cycle()
    await bench.cycle(grant=OWN)
    await bench.settle()
    assert bench.dut_writebacks == 1 and bench.written_back == [(17, hsiao.encode(data))]
    # Responses that must not queue.
    ignored = [
        POOL_RSP.pack(valid=1, src=SRC_CMD, addr=3, codeword=hsiao.encode(5), data=5),
        POOL_RSP.pack(valid=1, src=SRC_SCRUB, addr=4, codeword=7, data=7, uncorrectable=1,
                      syndrome=3),
        POOL_RSP.pack(valid=0, src=SRC_BUS, addr=6, codeword=hsiao.encode(9), data=9,
                      corrected=1),
    ]
    for rsp in ignored:
        await bench.cycle(rsp=rsp)
    # Stale: a write to the word was granted while the read was in flight.
    await bench.cycle(grant=write_grant(5))
    await bench.cycle(rsp=correctable_rsp(5, 9))
    await bench.settle()
    assert not bench.model and bench.dut_writebacks == 1 and bench.dut_drops == 0


@cocotb.test(**watchdog())
async def in_place_race(dut):
    """The in-place add case: a read of A returns a correctable word and a
    write to A is granted before the fix write-back. The stale corrected word
    must never be written: in flight (stale flag), in the response's cycle,
    and after it is queued, also behind other entries."""
    bench = FixBench(dut)
    await bench.start()
    addr_a, new_word = 40, hsiao.encode(0x1234)
    # Write granted while the read was in flight: the pool marks it stale.
    for gap in (1, 2):
        await bench.cycle(grant=write_grant(addr_a, wdata=new_word))
        for _ in range(gap - 1):
            await bench.cycle()
        await bench.cycle(rsp=correctable_rsp(addr_a, 0xAAAA))
        await bench.settle()
        assert not bench.model
    # Three cycles after the write the read saw the new word: it queues.
    await bench.cycle(grant=write_grant(addr_a, wdata=new_word))
    await bench.cycle()
    await bench.cycle()
    await bench.cycle(rsp=correctable_rsp(addr_a, 0x1234))
    await bench.drain()
    assert bench.written_back == [(addr_a, hsiao.encode(0x1234))]
    # Write to A granted in the response's own cycle.
    await bench.cycle(rsp=correctable_rsp(addr_a, 0xAAAA), grant=write_grant(addr_a, wdata=new_word))
    await bench.settle()
    assert not bench.model
    # Queued, then a write to A granted before the fix is: the entry dies.
    await bench.cycle(rsp=correctable_rsp(addr_a, 0xAAAA))
    assert bench.request()[0]
    await bench.cycle(grant=write_grant(addr_a, wdata=new_word))
    assert not bench.model
    await bench.settle()
    # Behind two other entries; reads of A and writes elsewhere keep it.
    await bench.cycle(rsp=correctable_rsp(41, 1))
    await bench.cycle(rsp=correctable_rsp(42, 2))
    await bench.cycle(rsp=correctable_rsp(addr_a, 0xAAAA), grant=read_grant(addr_a))
    await bench.cycle(grant=write_grant(43))
    await bench.cycle(grant=read_grant(addr_a, src=SRC_SCRUB))
    assert [addr for addr, _ in bench.model] == [41, 42, addr_a]
    await bench.cycle(grant=write_grant(addr_a, src=SRC_BUS, wdata=new_word))
    assert [addr for addr, _ in bench.model] == [41, 42]
    await bench.drain()
    assert [addr for addr, _ in bench.written_back] == [addr_a, 41, 42], bench.written_back
    assert bench.stale_drops == 2
    # Zeroize writes count as writes too.
    await bench.cycle(rsp=correctable_rsp(addr_a, 0xAAAA))
    await bench.cycle(grant=write_grant(addr_a, src=SRC_INIT))
    await bench.settle()
    assert not bench.model and [addr for addr, _ in bench.written_back] == [addr_a, 41, 42]


@cocotb.test(**watchdog())
async def full_queue_drop(dut):
    """Four entries fill the queue; a fifth correctable read is dropped and
    counted; the four leave in order with their own codewords."""
    bench = FixBench(dut)
    await bench.start()
    for index in range(FIX_DEPTH):
        await bench.cycle(rsp=correctable_rsp(100 + index, 1000 + index))
    await bench.cycle(rsp=correctable_rsp(200, 2000))
    await bench.cycle(rsp=correctable_rsp(201, 2001))
    await bench.settle()
    assert bench.dut_drops == 2, f"{bench.dut_drops} drop pulses, expected 2"
    await bench.drain()
    assert bench.written_back == [(100 + index, hsiao.encode(1000 + index))
                                  for index in range(FIX_DEPTH)]
    # With room again a correctable read queues.
    await bench.cycle(rsp=correctable_rsp(202, 2002))
    await bench.drain()
    assert bench.written_back[-1] == (202, hsiao.encode(2002))


@cocotb.test(**watchdog())
async def duplicate_reads_safe(dut):
    """Two correctable reads of one word queue at most two identical
    write-backs, and a later write to it still kills every copy."""
    bench = FixBench(dut)
    await bench.start()
    word = hsiao.encode(0x77)
    for addr in (9, 9):
        bench.dut.pool_fix_rsp_i.value = correctable_rsp(addr, 0x77)
        await FallingEdge(dut.clk_i)
    bench.dut.pool_fix_rsp_i.value = 0
    await FallingEdge(dut.clk_i)
    writes = []
    for _ in range(4):
        valid, request = bench.request()
        if valid:
            writes.append((request.addr, request.wdata))
            dut.arb_fix_grant_i.value = POOL_GRANT.pack(valid=1, src=SRC_FIX, we=1,
                                                        addr=request.addr, wdata=request.wdata)
        else:
            dut.arb_fix_grant_i.value = 0
        await FallingEdge(dut.clk_i)
    dut.arb_fix_grant_i.value = 0
    assert 1 <= len(writes) <= 2 and all(write == (9, word) for write in writes), writes
    # Queue two copies again, then a newer write kills them all.
    for addr in (9, 9):
        bench.dut.pool_fix_rsp_i.value = correctable_rsp(addr, 0x77)
        await FallingEdge(dut.clk_i)
    bench.dut.pool_fix_rsp_i.value = 0
    dut.arb_fix_grant_i.value = write_grant(9)
    await FallingEdge(dut.clk_i)
    dut.arb_fix_grant_i.value = 0
    await FallingEdge(dut.clk_i)
    assert not bench.request()[0], "a fix entry survived a newer write to its address"


@cocotb.test(**watchdog())
async def random_against_model(dut):
    """Random responses and grants on a few addresses against the reference
    queue, with a reset in operation."""
    bench = FixBench(dut)
    await bench.start()
    rng = random.Random(77)
    addresses = list(range(12))
    for phase in range(2):
        for step in range(8000):
            # Stretches of a busy port (the queue fills) and of a free one.
            own_rate = 0.08 if (step // 200) % 2 else 0.5
            held = {addr for addr, _ in bench.model}
            # Grant: the queue's own request, or any other access.
            grant = 0
            valid, _ = bench.request()
            roll = rng.random()
            if valid and roll < own_rate:
                grant = OWN
            elif roll < own_rate + 0.35:
                src = rng.choice((SRC_INIT, SRC_SCRUB, SRC_WQ, SRC_BUS, SRC_CMD))
                grant = POOL_GRANT.pack(valid=1, src=src, we=rng.getrandbits(1),
                                        addr=rng.choice(addresses), wdata=rng.getrandbits(72))
            # Response: any kind; correctable ones only for words not queued
            # (duplicates are covered on their own); stale when a write to
            # the word was granted in the two cycles before.
            rsp = 0
            if rng.random() < 0.6:
                kind = rng.choice(("corr", "corr", "corr", "clean", "uncorr", "invalid"))
                addr = rng.choice(addresses)
                data = rng.getrandbits(64)
                if kind == "corr" and addr in held:
                    kind = "clean"
                fields = dict(valid=1, src=rng.choice(READ_SOURCES), addr=addr, data=data,
                              codeword=hsiao.encode(data), syndrome=rng.getrandbits(8),
                              tag=rng.getrandbits(21))
                if kind == "corr":
                    fields.update(corrected=1)
                elif kind == "uncorr":
                    fields.update(uncorrectable=1)
                elif kind == "invalid":
                    fields.update(valid=0, corrected=1)
                rsp = POOL_RSP.pack(**fields)
                # Keep clear of the one case the specification leaves open:
                # a response into a full queue that frees a slot this cycle.
                decoded = POOL_RSP.unpack(rsp)
                frees = grant == OWN or (grant and POOL_GRANT.unpack(grant).we and any(
                    entry[0] == POOL_GRANT.unpack(grant).addr for entry in bench.model))
                if decoded.corrected and len(bench.model) >= FIX_DEPTH and frees:
                    rsp = 0
            await bench.cycle(rsp=rsp, grant=grant)
        await bench.settle()
        dut._log.info("phase %d: write-backs %d, stale drops %d, full drops %d", phase,
                      bench.model_writebacks, bench.stale_drops, bench.model_drops)
        assert bench.model_writebacks > 500 and bench.stale_drops > 100 and bench.model_drops > 20
        if phase == 0:
            # Reset in operation with entries queued: the queue comes back empty.
            while len(bench.model) < 3:
                await bench.cycle(rsp=correctable_rsp(rng.choice(
                    [addr for addr in addresses if addr not in {a for a, _ in bench.model}]), 5))
            await bench.reset()
