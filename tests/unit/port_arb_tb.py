"""cocotb tests of iv_port_arb (bench port_arb_bench).

The arbiter alone is fixed priority, so its checks are per cycle: at most one
grant, the highest-priority eligible request wins, a request always gets the
port (work conservation), the granted access is the granted request, and
nothing but init is granted before init_done. The starvation bounds (scrub
within 8 cycles of falling due, bus window within 16) hold only when the
other requesters obey the specification's limits, so they are measured with
behavioural requesters written from the specification around the real
arbiter: a fix queue of FixDepth entries fed by correctable reads, a scrub
timer, a write queue of WqDepth entries behind sequencer credits, one bus
access at a time, command reads whenever a credit is free, and a
gather/scatter unit that commits write units from words it already holds
(no read) only while no bus request stands.
"""
import random
from collections import deque

import cocotb
from cocotb.triggers import Timer

from pool_types import (CMD_TAG, NUM_SRC, POOL_GRANT, POOL_REQ, SRC_BUS, SRC_CMD, SRC_FIX,
                        SRC_INIT, SRC_NAMES, SRC_SCRUB, SRC_WQ, check_width, grant_of)

STEP_NS = 1  # one arbitration cycle per step (the arbiter has no clock)
MAX_CYCLES = 200000
FIX_DEPTH = 4
WQ_DEPTH = 8
READ_LATENCY = 3  # grant in t, response visible in t+3
WQ_ENTRY_DELAY = 6  # last read granted in t: write-queue entry visible in t+6
SCRUB_BOUND = 8
BUS_BOUND = 16


def watchdog():
    return {"timeout_time": MAX_CYCLES * STEP_NS, "timeout_unit": "ns"}


class ArbDriver:
    """Drives one cycle's requests and returns the arbiter's answer, checking
    the per-cycle rules on every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.cycles = 0
        self.grants = [0] * NUM_SRC
        check_width(dut.arb_pool_grant_o, POOL_GRANT)
        assert len(dut.src_arb_req_i) == NUM_SRC * POOL_REQ.width

    async def cycle(self, init_done, requests):
        """`requests`: {src: packed pool_req_t} of the valid requesters.
        Returns the granted src or None."""
        valid = 0
        packed = 0
        for src, request in requests.items():
            valid |= 1 << src
            packed |= request << (src * POOL_REQ.width)
        self.dut.init_done_i.value = int(init_done)
        self.dut.src_arb_valid_i.value = valid
        self.dut.src_arb_req_i.value = packed
        await Timer(STEP_NS, unit="ns")
        self.cycles += 1
        grant_vector = self.dut.arb_src_grant_o.value.to_unsigned()
        port_grant = self.dut.arb_pool_grant_o.value.to_unsigned()
        eligible = valid if init_done else valid & (1 << SRC_INIT)
        expected_src = next((src for src in range(NUM_SRC) if (eligible >> src) & 1), None)
        where = f"cycle {self.cycles} init_done={int(init_done)} valid={valid:06b}"
        assert grant_vector & (grant_vector - 1) == 0, f"{where}: grants {grant_vector:06b} not one-hot"
        if expected_src is None:
            assert grant_vector == 0, f"{where}: grant {grant_vector:06b} with nothing eligible"
            assert POOL_GRANT.unpack(port_grant).valid == 0, f"{where}: port grant valid with no grant"
            return None
        assert grant_vector == 1 << expected_src, (
            f"{where}: granted {grant_vector:06b}, expected {SRC_NAMES[expected_src]} "
            "(highest-priority eligible request; the port must not idle)")
        expected_grant = grant_of(expected_src, requests[expected_src])
        assert port_grant == expected_grant, (
            f"{where}: port grant {POOL_GRANT.unpack(port_grant)} differs from the request "
            f"{POOL_GRANT.unpack(expected_grant)}")
        self.grants[expected_src] += 1
        return expected_src


def random_request(rng):
    return POOL_REQ.pack(we=rng.getrandbits(1), addr=rng.getrandbits(13),
                         wdata=rng.getrandbits(72), tag=rng.getrandbits(CMD_TAG.width))


@cocotb.test(**watchdog())
async def random_patterns(dut):
    """Random request vectors and contents, init_done random in blocks: one
    grant, priority, work conservation, grant contents, init only before
    init_done."""
    rng = random.Random(5)
    driver = ArbDriver(dut)
    init_done = False
    for cycle in range(20000):
        if cycle % 97 == 0:
            init_done = rng.random() < 0.7
        density = rng.choice((0.1, 0.3, 0.6, 0.9))
        requests = {src: random_request(rng) for src in range(NUM_SRC) if rng.random() < density}
        await driver.cycle(init_done, requests)
    # Every source has won the port somewhere in the run.
    assert all(driver.grants), f"grants per source {driver.grants}"
    dut._log.info("random patterns: %d cycles, grants per source %s", driver.cycles,
                  dict(zip(SRC_NAMES, driver.grants)))


@cocotb.test(**watchdog())
async def exhaustive_vectors(dut):
    """Every request vector with init_done low and high."""
    rng = random.Random(6)
    driver = ArbDriver(dut)
    for init_done in (False, True):
        for valid in range(1 << NUM_SRC):
            requests = {src: random_request(rng) for src in range(NUM_SRC) if (valid >> src) & 1}
            await driver.cycle(init_done, requests)


class BehaviouralPort:
    """The requesters around the arbiter, written from the specification's pool
    port section. Each cycle: build the flopped requests, arbitrate, then
    advance every requester by what was granted."""

    def __init__(self, rng, nreg, scrub_interval, correctable_rate, bus_write_rate, step_reads,
                 fix_burst_rate=0.0, gs_commit_rate=0.0, gs_hold=True):
        self.rng = rng
        self.fix_burst_rate = fix_burst_rate
        # Gather/scatter commits without a read: a credit taken, the entry
        # visible a few cycles later; held while a bus request stands.
        self.gs_commit_rate = gs_commit_rate
        self.gs_hold = gs_hold
        self.nreg = nreg
        self.scrub_interval = scrub_interval
        self.correctable_rate = correctable_rate
        self.bus_write_rate = bus_write_rate
        self.step_reads = step_reads
        self.cycle = 0
        # Zeroize: one write per word, init_done the cycle after the last.
        self.zero_next = 0
        self.init_done = False
        self.init_done_cycle = None
        # Scrub timer, counted from when the read fell due.
        self.scrub_due_cycle = None
        self.scrub_next_due = None
        self.scrub_addr = 0
        self.scrub_waits = []
        # Reads in flight: response cycle -> was it correctable.
        self.responses = {}
        # Fix queue: corrected words waiting for a write-back.
        self.fix_queue = deque()
        self.fix_drops = 0
        self.fix_peak = 0
        # Write queue and the sequencer's credits.
        self.wq = deque()  # cycles at which each entry becomes visible
        self.wq_pending = []  # entries still in the datapath (visible cycle)
        self.credits = WQ_DEPTH
        self.step_read_index = 0
        self.step_reads_now = self.rng.choice(self.step_reads)
        # Bus: one access at a time.
        self.bus_request_cycle = None
        self.bus_next_request = 2
        self.bus_waits = []
        self.grant_log = []

    def requests(self):
        requests = {}
        if not self.init_done and self.zero_next < self.nreg:
            requests[SRC_INIT] = POOL_REQ.pack(we=1, addr=self.zero_next)
        if self.fix_queue:
            requests[SRC_FIX] = POOL_REQ.pack(we=1, addr=self.fix_queue[0])
        if self.scrub_due_cycle is not None:
            requests[SRC_SCRUB] = POOL_REQ.pack(we=0, addr=self.scrub_addr)
        if self.wq and self.wq[0] <= self.cycle:
            requests[SRC_WQ] = POOL_REQ.pack(we=1, addr=self.rng.randrange(self.nreg))
        if self.bus_request_cycle is not None:
            requests[SRC_BUS] = POOL_REQ.pack(we=int(self.bus_is_write),
                                              addr=self.rng.randrange(self.nreg))
        # A step's first read needs a credit; its later reads hold it already.
        if self.step_read_index > 0 or self.credits > 0:
            requests[SRC_CMD] = POOL_REQ.pack(we=0, addr=self.rng.randrange(self.nreg))
        return requests

    def start_of_cycle(self):
        """Requests that become visible this cycle (from flops set last cycle)."""
        if self.init_done and self.scrub_next_due is not None and self.cycle == self.scrub_next_due:
            assert self.scrub_due_cycle is None, (
                f"cycle {self.cycle}: scrub read fell due again before the last was granted")
            self.scrub_due_cycle = self.cycle
            self.scrub_next_due += self.scrub_interval
        if self.bus_request_cycle is None and self.bus_next_request is not None \
                and self.cycle >= self.bus_next_request:
            self.bus_request_cycle = self.cycle
            self.bus_is_write = self.rng.random() < self.bus_write_rate
        while self.wq_pending and self.wq_pending[0] <= self.cycle:
            self.wq.append(self.wq_pending.pop(0))
        # The fix queue at its limit. Fed only by reads, one a cycle, and
        # drained first, it rarely holds more than one entry; a burst fills
        # it to FixDepth while nobody waits, so that a scrub read or a bus
        # access falling due next finds the specification's worst case ahead
        # of it (the queue refills only from reads already in flight).
        if self.init_done and not self.fix_queue and self.scrub_due_cycle is None \
                and self.bus_request_cycle is None and self.rng.random() < self.fix_burst_rate:
            while len(self.fix_queue) < FIX_DEPTH:
                self.fix_queue.append(self.rng.randrange(self.nreg))

    def end_of_cycle(self, granted):
        bus_requested = self.bus_request_cycle is not None
        self.grant_log.append(granted)
        self.fix_peak = max(self.fix_peak, len(self.fix_queue))
        # Responses of reads granted three cycles ago reach the fix queue; a
        # full queue drops the entry (the scrubber repairs the word later).
        correctable = self.responses.pop(self.cycle, False)
        if correctable:
            if len(self.fix_queue) >= FIX_DEPTH:
                self.fix_drops += 1
            else:
                self.fix_queue.append(self.rng.randrange(self.nreg))
        if granted == SRC_INIT:
            self.zero_next += 1
            if self.zero_next == self.nreg:
                self.init_done = True
                self.init_done_cycle = self.cycle + 1
                self.scrub_next_due = self.cycle + 1 + self.scrub_interval
        elif granted == SRC_FIX:
            # The entry was enqueued from last cycle's flops; pop it.
            self.fix_queue.popleft()
        elif granted == SRC_SCRUB:
            self.scrub_waits.append(self.cycle - self.scrub_due_cycle)
            self.scrub_due_cycle = None
            self.scrub_addr = (self.scrub_addr + 1) % self.nreg
            self.read_granted()
        elif granted == SRC_WQ:
            self.wq.popleft()
            self.credits += 1
        elif granted == SRC_BUS:
            # Accesses stall until zeroize ends; the bound counts from then.
            self.bus_waits.append(self.cycle - max(self.bus_request_cycle, self.init_done_cycle))
            self.bus_request_cycle = None
            if self.bus_is_write:
                response = self.cycle + 1
            else:
                response = self.cycle + READ_LATENCY
                self.read_granted()
            self.bus_next_request = response + 1 + self.rng.choice((0, 0, 1, 2, 5))
        elif granted == SRC_CMD:
            if self.step_read_index == 0:
                self.credits -= 1
            self.read_granted()
            self.step_read_index += 1
            if self.step_read_index == self.step_reads_now:
                self.step_read_index = 0
                self.step_reads_now = self.rng.choice(self.step_reads)
                self.wq_pending.append(self.cycle + WQ_ENTRY_DELAY)
        if self.init_done and self.credits > 0 and not (self.gs_hold and bus_requested) \
                and self.rng.random() < self.gs_commit_rate:
            self.credits -= 1
            self.wq_pending.append(self.cycle + self.rng.choice((2, 3, 4)))
            self.wq_pending.sort()
        assert 0 <= self.credits <= WQ_DEPTH
        assert len(self.wq) + len(self.wq_pending) + (self.step_read_index > 0) \
            == WQ_DEPTH - self.credits, "credit accounting"
        self.cycle += 1

    def read_granted(self):
        self.responses[self.cycle + READ_LATENCY] = self.rng.random() < self.correctable_rate


async def run_behavioural(dut, seed, cycles, **options):
    rng = random.Random(seed)
    driver = ArbDriver(dut)
    port = BehaviouralPort(rng, **options)
    for _ in range(cycles):
        port.start_of_cycle()
        requests = port.requests()
        granted = await driver.cycle(port.init_done, requests)
        if port.init_done and not port.gs_commit_rate:
            assert granted is not None, "work conservation: the command reader always asks"
        port.end_of_cycle(granted)
    assert port.init_done, "zeroize never finished"
    assert port.scrub_waits, "no scrub read was granted"
    assert port.bus_waits, "no bus access was granted"
    busy = sum(1 for src in port.grant_log[port.init_done_cycle:] if src is not None)
    dut._log.info(
        "%s: scrub reads %d, longest due-to-grant %d (bound %d); bus accesses %d, longest "
        "wait %d (bound %d); fix queue peak %d, drops %d; port busy %d of %d cycles after init",
        options, len(port.scrub_waits), max(port.scrub_waits), SCRUB_BOUND,
        len(port.bus_waits), max(port.bus_waits), BUS_BOUND, port.fix_peak, port.fix_drops, busy,
        len(port.grant_log) - port.init_done_cycle)
    return port


def wait_histogram(waits):
    histogram = {}
    for wait in waits:
        histogram[wait] = histogram.get(wait, 0) + 1
    return dict(sorted(histogram.items()))


@cocotb.test(**watchdog())
async def starvation_bounds(dut):
    """Behavioural requesters at the specification's limits, port loaded every
    cycle: a scrub read granted within 8 cycles of falling due, a bus window
    access within 16 of its request."""
    scenarios = [
        # Occasional upsets, the normal case.
        dict(seed=21, cycles=30000, nreg=64, scrub_interval=16, correctable_rate=0.02,
             bus_write_rate=0.5, step_reads=(1, 2, 3)),
        # Many correctable reads: the fix queue fills.
        dict(seed=22, cycles=30000, nreg=64, scrub_interval=16, correctable_rate=0.5,
             bus_write_rate=0.5, step_reads=(2,)),
        # Every read correctable: the fix queue runs full and drops.
        dict(seed=24, cycles=30000, nreg=64, scrub_interval=16, correctable_rate=1.0,
             bus_write_rate=0.2, step_reads=(1, 2)),
        # The fix queue filled to FixDepth in bursts, on top of correctable reads.
        dict(seed=25, cycles=40000, nreg=64, scrub_interval=16, correctable_rate=0.3,
             bus_write_rate=0.2, step_reads=(1, 2, 3), fix_burst_rate=0.2),
        # Default interval, reads of two sources per step.
        dict(seed=23, cycles=20000, nreg=128, scrub_interval=64, correctable_rate=0.1,
             bus_write_rate=0.3, step_reads=(2, 3)),
        # Gather/scatter commits from words it holds, in every cycle it may.
        dict(seed=26, cycles=15000, nreg=64, scrub_interval=16, correctable_rate=0.02,
             bus_write_rate=0.5, step_reads=(1, 2, 3), gs_commit_rate=1.0),
        # The same beside fix-queue bursts and many correctable reads.
        dict(seed=27, cycles=15000, nreg=64, scrub_interval=16, correctable_rate=0.3,
             bus_write_rate=0.2, step_reads=(1, 2), fix_burst_rate=0.2, gs_commit_rate=0.7),
    ]
    for scenario in scenarios:
        seed = scenario.pop("seed")
        cycles = scenario.pop("cycles")
        port = await run_behavioural(dut, seed, cycles, **scenario)
        dut._log.info("scrub waits %s", wait_histogram(port.scrub_waits))
        dut._log.info("bus waits %s", wait_histogram(port.bus_waits))
        assert max(port.scrub_waits) <= SCRUB_BOUND, (
            f"scrub read waited {max(port.scrub_waits)} cycles after falling due (bound {SCRUB_BOUND})")
        assert max(port.bus_waits) <= BUS_BOUND, (
            f"bus access waited {max(port.bus_waits)} cycles (bound {BUS_BOUND})")
        # The scenario really loaded the port: waits above zero were seen.
        assert max(port.scrub_waits) > 0 and max(port.bus_waits) > 0


@cocotb.test(**watchdog())
async def bus_bound_needs_commit_hold(dut):
    """Gather/scatter commits that ignore a standing bus request refill the
    write queue in every cycle the bus waits, so the bus waits past its bound:
    the reason the unit holds its commits while a bus request stands."""
    port = await run_behavioural(dut, 28, 5000, nreg=64, scrub_interval=16,
                                 correctable_rate=0.0, bus_write_rate=0.5, step_reads=(2,),
                                 gs_commit_rate=1.0, gs_hold=False)
    # The request still standing at the end has waited too.
    standing = [port.cycle - port.bus_request_cycle] if port.bus_request_cycle is not None else []
    longest = max(port.bus_waits + standing)
    dut._log.info("bus waits without the hold %s, standing %s", wait_histogram(port.bus_waits),
                  standing)
    assert longest > BUS_BOUND, f"without the hold the bus still waited at most {longest} cycles"
