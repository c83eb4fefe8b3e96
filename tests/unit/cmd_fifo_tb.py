"""cocotb tests of the command FIFOs and their shared command store
(cmd_store_bench: CHANNELS iv_cmd_fifo beside one iv_cmd_store) against
Python queues: level, full, head valid and head contents under random push,
pop and flush on every channel; a push to an empty FIFO is the head in the
next cycle; refill latency alone and behind push-buffer writes; the busy
flag after every store push; single-bit upsets in the store corrected on
refill and counted once per entry, double-bit ones raising head_ecc_err;
head-register upsets flagged dirty for one cycle and corrected in place."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import sram_upset
from model import hsiao

CLOCK_NS = 10
MAX_CYCLES = 60000
CMD_BITS = 128
HALF_BITS = 64
CODE_BITS = 72
HALF_MASK = (1 << HALF_BITS) - 1
HALVES = ("lo", "hi")
# Refill latency with the store port free: a pop in cycle t, the next head
# valid in cycle t + 5 (the specification's command store section).
REFILL_CYCLES = 5
# A head that stays invalid longer than this with entries queued is a hang:
# a refill waits two cycles per store push (store pushes stop when the store
# is full, a flush makes room again) and two per refill ahead of it.


async def watchdog(dut):
    for _ in range(MAX_CYCLES):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: test still running after {MAX_CYCLES} cycles")


def random_command(rng):
    return rng.getrandbits(CMD_BITS)


def half_data(cmd, half):
    return (cmd >> (HALF_BITS if half == "hi" else 0)) & HALF_MASK


def clean_codeword(cmd, half):
    return hsiao.encode(half_data(cmd, half))


class Entry:
    """A queued command and the upsets the bench put into its copies."""

    def __init__(self, cmd):
        self.cmd = cmd
        # Bits flipped per half in the store copy and in the head register.
        self.store_flips = {"lo": 0, "hi": 0}
        self.head_flips = {"lo": 0, "hi": 0}
        self.refilled = False

    def store_uncorrectable(self):
        return any(bin(mask).count("1") >= 2 for mask in self.store_flips.values())

    def store_correctable(self):
        return (not self.store_uncorrectable()
                and any(bin(mask).count("1") == 1 for mask in self.store_flips.values()))

    def uncorrectable(self):
        # A double upset stored goes into the head register as it is.
        return self.store_uncorrectable() or any(
            bin(mask).count("1") >= 2 for mask in self.head_flips.values())


class StoreBench:
    """Drives the bench in the clock's low phase and checks it every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.channels = int(dut.CHANNELS.value)
        self.depth = int(dut.FIFO_DEPTH.value)
        self.slots = self.depth
        self.refill_bound = REFILL_CYCLES + 4 * self.channels * self.depth + 2 * self.channels
        self.queues = [deque() for _ in range(self.channels)]
        self.wrap = dut.u_store.u_wrap
        self.expected_reports = [0] * self.channels
        self.observed_reports = [0] * self.channels
        self.expect_busy = False
        self.invalid_run = [0] * self.channels
        self.pop_cycle = [None] * self.channels
        self.refill_latencies = []
        self.cycle_count = 0
        self.honour_busy = True
        # Requests of the coming edge, set by drive().
        self.push = None
        self.pops = set()
        self.flushes = set()
        self.observed = {}
        # The last requests, logged when a check fails.
        self.history = deque(maxlen=24)

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        self.apply()
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(watchdog(dut))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        await Timer(1, unit="ns")

    # -- reading the outputs -------------------------------------------------
    def bit(self, signal, chan):
        return (int(signal.value) >> chan) & 1

    def observe(self):
        """Sample every output (in a read-only phase) into self.observed."""
        dut = self.dut
        levels = int(dut.fifo_fe_level_o.value)
        heads = int(dut.fifo_sched_head_o.value)
        fixed = int(dut.fifo_sched_head_fixed_o.value)
        self.observed = {
            "valid": int(dut.fifo_sched_head_valid_o.value),
            "dirty": int(dut.fifo_sched_head_dirty_o.value),
            "ecc_err": int(dut.fifo_sched_head_ecc_err_o.value),
            "full": int(dut.fifo_fe_full_o.value),
            "corrected": int(dut.fifo_fe_corrected_o.value),
            "busy": int(dut.store_fe_busy_o.value),
            "level": [(levels >> (4 * chan)) & 0xF for chan in range(self.channels)],
            "head": [(heads >> (128 * chan)) & ((1 << 128) - 1) for chan in range(self.channels)],
            "fixed": [(fixed >> (128 * chan)) & ((1 << 128) - 1) for chan in range(self.channels)],
        }

    def valid(self, chan):
        return (self.observed["valid"] >> chan) & 1

    def compare(self):
        obs = self.observed
        assert int(self.dut.tmr_mismatch_o.value) == 0, "TMR mismatch without an upset"
        # Busy exactly in the cycle after a store push.
        assert obs["busy"] == int(self.expect_busy), (
            f"busy {obs['busy']}, expected {int(self.expect_busy)} (one cycle after a store push)")
        for chan in range(self.channels):
            queue = self.queues[chan]
            level = len(queue)
            assert obs["level"][chan] == level, (
                f"channel {chan}: level {obs['level'][chan]}, expected {level}")
            assert (obs["full"] >> chan) & 1 == int(level == self.depth), f"channel {chan}: full"
            self.observed_reports[chan] += (obs["corrected"] >> chan) & 1
            if not self.valid(chan):
                self.invalid_run[chan] = self.invalid_run[chan] + 1 if level else 0
                assert self.invalid_run[chan] <= self.refill_bound, (
                    f"channel {chan}: head invalid for {self.invalid_run[chan]} cycles at level {level}")
                continue
            self.invalid_run[chan] = 0
            assert level, f"channel {chan}: head valid with an empty queue"
            if self.pop_cycle[chan] is not None:
                self.refill_latencies.append(self.cycle_count - self.pop_cycle[chan])
                self.pop_cycle[chan] = None
            entry = queue[0]
            if not entry.refilled:
                # First cycle as the head: an entry corrected on its way in
                # from the store was counted at the refill's last edge.
                entry.refilled = True
                self.expected_reports[chan] += int(entry.store_correctable())
            err = (obs["ecc_err"] >> chan) & 1
            dirty = (obs["dirty"] >> chan) & 1
            assert err == int(entry.uncorrectable()), (
                f"channel {chan}: head_ecc_err {err}, expected {int(entry.uncorrectable())}")
            head_dirty = entry.store_uncorrectable() or any(entry.head_flips.values())
            assert dirty == int(head_dirty), (
                f"channel {chan}: dirty {dirty}, expected {int(head_dirty)}")
            if not err:
                assert obs["fixed"][chan] == entry.cmd, (
                    f"channel {chan}: corrected head {obs['fixed'][chan]:#034x}, "
                    f"expected {entry.cmd:#034x}")
            if not dirty:
                assert obs["head"][chan] == entry.cmd, (
                    f"channel {chan}: raw head {obs['head'][chan]:#034x}, expected {entry.cmd:#034x}")

    # -- driving -------------------------------------------------------------
    def head_free(self, chan):
        """The head register takes a push on this channel at the coming edge."""
        level = len(self.queues[chan])
        popping = chan in self.pops and self.valid(chan) and chan not in self.flushes
        return chan in self.flushes or level == 0 or (level == 1 and popping)

    def can_push(self, chan):
        if len(self.queues[chan]) >= self.depth:
            return False
        return self.head_free(chan) or not (self.honour_busy and self.observed["busy"])

    def apply(self):
        dut = self.dut
        push_bits = 0
        if self.push is not None:
            push_bits = 1 << self.push[0]
            dut.fe_fifo_cmd_i.value = self.push[1]
        else:
            dut.fe_fifo_cmd_i.value = 0
        dut.fe_fifo_push_i.value = push_bits
        dut.sched_fifo_pop_i.value = sum(1 << chan for chan in self.pops)
        dut.sched_fifo_flush_i.value = sum(1 << chan for chan in self.flushes)

    def clock_model(self):
        """Update the queues for the edge that takes the applied requests."""
        obs = self.observed
        busy = obs["busy"]
        store_push = False
        for chan in range(self.channels):
            queue = self.queues[chan]
            flush = chan in self.flushes
            pop = chan in self.pops and self.valid(chan) and not flush
            pushed = self.push is not None and self.push[0] == chan
            free = self.head_free(chan)
            full_before = len(queue) >= self.depth
            accepted = pushed and not full_before and (free or not busy)
            head = queue[0] if queue else None
            # A valid correctable head is reported at the next cycle (written
            # back unless popped), unless flushed.
            if head is not None and self.valid(chan) and not flush:
                if not head.uncorrectable() and any(head.head_flips.values()):
                    self.expected_reports[chan] += 1
                    if not pop:
                        head.head_flips = {"lo": 0, "hi": 0}
            if flush:
                queue.clear()
                self.pop_cycle[chan] = None
            elif pop:
                queue.popleft()
                if queue:
                    self.pop_cycle[chan] = self.cycle_count
            if accepted:
                queue.append(Entry(self.push[1]))
                store_push = store_push or not free
        self.expect_busy = store_push

    async def cycle(self, push=None, pops=(), flushes=(), upsets=()):
        """One clock. Call in the low phase outside a read-only phase: apply
        the upsets, observe and check the outputs, apply the requests (the
        push given as (channel, command), dropped if the FIFO cannot take it
        now), clock, and return in the next low phase."""
        for upset in upsets:
            upset()
        await ReadOnly()
        self.observe()
        try:
            self.compare()
        except AssertionError:
            for line in self.history:
                self.dut._log.error(line)
            raise
        await Timer(1, unit="ns")
        self.pops = {chan for chan in pops if self.valid(chan)}
        self.flushes = set(flushes)
        self.push = push if push is not None and self.can_push(push[0]) else None
        self.apply()
        self.history.append(
            f"cycle {self.cycle_count}: push {self.push and (self.push[0], hex(self.push[1]))} "
            f"pops {sorted(self.pops)} flushes {sorted(self.flushes)} busy {self.observed['busy']} "
            f"valid {self.observed['valid']:#x} levels {self.observed['level']}")
        await RisingEdge(self.dut.clk_i)
        self.clock_model()
        self.cycle_count += 1
        self.push = None
        self.pops = set()
        self.flushes = set()
        await FallingEdge(self.dut.clk_i)
        self.apply()
        await Timer(1, unit="ns")

    async def idle(self, cycles=1):
        for _ in range(cycles):
            await self.cycle()

    async def settle(self):
        """Idle until every queued channel has a valid head and the store
        has written everything (its port is free)."""
        for _ in range(self.refill_bound):
            await ReadOnly()
            self.observe()
            ready = all(self.valid(chan) or not self.queues[chan] for chan in range(self.channels))
            if ready and not self.observed["busy"] and int(self.dut.u_store.buf_write.value) == 0:
                await Timer(1, unit="ns")
                return
            await Timer(1, unit="ns")
            await self.cycle()
        raise AssertionError("the FIFOs did not settle")

    async def final_check(self):
        await self.idle(2)
        assert self.observed_reports == self.expected_reports, (
            f"correction reports {self.observed_reports}, expected {self.expected_reports}")

    # -- storage access --------------------------------------------------------
    def lo_row(self, chan, slot):
        return (chan * self.slots + slot) * 2

    def store_row(self, chan, position, half):
        """Store row holding one half of queue entry `position` (>= 1),
        found by its contents among the channel's slots."""
        entry = self.queues[chan][position]
        wanted = half_data(entry.cmd, half)
        rows = []
        for slot in range(self.slots):
            row = self.lo_row(chan, slot) + (half == "hi")
            word = sram_upset.store_read_word(self.wrap, row)
            if word is not None and bin((word & HALF_MASK) ^ wanted).count("1") <= 2:
                rows.append(row)
        assert len(rows) == 1, f"channel {chan} entry {position} {half} found in rows {rows}"
        return rows[0]

    def flip_store(self, chan, position, half, bits):
        row = self.store_row(chan, position, half)
        for bit in bits:
            sram_upset.store_flip_bit(self.wrap, row, bit)
            self.queues[chan][position].store_flips[half] ^= 1 << bit

    def head_handle(self, chan, half):
        fifo = self.dut.gen_chan[chan].u_fifo
        return fifo.head_lo_q if half == "lo" else fifo.head_hi_q

    def flip_head(self, chan, half, bits):
        handle = self.head_handle(chan, half)
        word = int(handle.value)
        for bit in bits:
            word ^= 1 << bit
            self.queues[chan][0].head_flips[half] ^= 1 << bit
        handle.value = Immediate(word)

    def assert_head_clean(self, chan):
        entry = self.queues[chan][0]
        for half in HALVES:
            got = int(self.head_handle(chan, half).value)
            want = clean_codeword(entry.cmd, half)
            assert got == want, (
                f"channel {chan} head register {half} holds {got:#020x}, expected {want:#020x}")


async def fill(bench, rng, chans, level):
    """Push fresh commands round the channels until each holds `level`."""
    while any(len(bench.queues[chan]) < level for chan in chans):
        for chan in chans:
            if len(bench.queues[chan]) < level:
                await bench.cycle(push=(chan, random_command(rng)))
    await bench.settle()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def random_traffic(dut):
    """Random push, pop and flush on every channel, pushes back to back where
    the busy flag allows; levels, heads and refills checked every cycle."""
    bench = StoreBench(dut)
    await bench.start()
    rng = random.Random(10 + bench.depth)
    pushes = 0
    for _ in range(6000):
        push = None
        if rng.random() < 0.7:
            push = (rng.randrange(bench.channels), random_command(rng))
        pops = [chan for chan in range(bench.channels) if rng.random() < 0.12]
        flushes = [chan for chan in range(bench.channels) if rng.random() < 0.005]
        await bench.cycle(push=push, pops=pops, flushes=flushes)
        pushes += bench.expect_busy
    await bench.settle()
    await bench.final_check()
    assert pushes > 500, f"only {pushes} pushes into the store"
    assert len(bench.refill_latencies) > 200, f"only {len(bench.refill_latencies)} refills"
    assert min(bench.refill_latencies) == REFILL_CYCLES, (
        f"fastest refill {min(bench.refill_latencies)} cycles, expected {REFILL_CYCLES}")
    assert max(bench.refill_latencies) > REFILL_CYCLES, "no refill waited for the push buffer"
    dut._log.info(f"refill latencies: min {min(bench.refill_latencies)}, "
                  f"max {max(bench.refill_latencies)}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def push_to_empty_and_refill_latency(dut):
    """A push to an empty FIFO is the head in the next cycle; a refill with
    the port free takes REFILL_CYCLES; a store push in the pop cycle delays
    it by its two writes; a flush at any point of a refill leaves only the
    push of the flush cycle (if any), and later heads are intact."""
    bench = StoreBench(dut)
    await bench.start()
    rng = random.Random(20 + bench.depth)
    for chan in range(bench.channels):
        await bench.cycle(push=(chan, random_command(rng)))
        await ReadOnly()
        bench.observe()
        assert bench.valid(chan), f"channel {chan}: pushed head not valid in the next cycle"
        await Timer(1, unit="ns")
    other = {chan: (chan + 1) % bench.channels for chan in range(bench.channels)}
    for round_index in range(20 * bench.channels):
        chan = round_index % bench.channels
        await fill(bench, rng, [chan], 2)
        await fill(bench, rng, [other[chan]], 1)
        collide = round_index % 3 == 1 and bench.channels > 1
        start = bench.cycle_count
        push = (other[chan], random_command(rng)) if collide else None
        await bench.cycle(push=push, pops=[chan])
        while True:
            await ReadOnly()
            bench.observe()
            await Timer(1, unit="ns")
            if bench.valid(chan):
                break
            await bench.cycle()
        latency = bench.cycle_count - start
        want = REFILL_CYCLES + (2 if collide else 0)
        assert latency == want, f"refill took {latency} cycles, expected {want}"
        # Flush a refill at every offset, with or without a push in it.
        await fill(bench, rng, [chan], 2)
        await bench.cycle(pops=[chan])
        for _ in range(round_index % (REFILL_CYCLES + 1)):
            await bench.cycle()
        kept = random_command(rng) if round_index % 2 else None
        await bench.cycle(push=(chan, kept) if kept is not None else None, flushes=[chan])
        assert [entry.cmd for entry in bench.queues[chan]] == ([kept] if kept is not None else [])
        await bench.cycle(push=(chan, random_command(rng)))
        await bench.idle(4)
        while any(bench.queues):
            await bench.cycle(pops=range(bench.channels))
        await bench.settle()
    await bench.final_check()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def store_upsets(dut):
    """Single-bit upsets in the store (data or check bits, one or both halves)
    are corrected on refill: the head register is loaded clean and FIFO_CORR
    counts the entry once; a double-bit upset in one half reaches the head
    register as stored and raises head_ecc_err, not counted."""
    bench = StoreBench(dut)
    await bench.start()
    rng = random.Random(30 + bench.depth)
    seen = {"single": 0, "both": 0, "double": 0, "check_bit": 0}
    # Fewer channels hold fewer entries a round: more rounds.
    for round_index in range(60 if bench.channels >= 4 else 240):
        chans = list(range(bench.channels))
        await fill(bench, rng, chans, bench.depth)
        for chan in chans:
            for position in range(1, len(bench.queues[chan])):
                roll = rng.random()
                if roll < 0.2:
                    half = rng.choice(HALVES)
                    bench.flip_store(chan, position, half, rng.sample(range(CODE_BITS), 2))
                    seen["double"] += 1
                elif roll < 0.8:
                    halves = HALVES if rng.random() < 0.3 else [rng.choice(HALVES)]
                    for half in halves:
                        bit = rng.randrange(CODE_BITS)
                        seen["check_bit"] += bit >= hsiao.DATA_BITS
                        bench.flip_store(chan, position, half, [bit])
                    seen["single" if len(halves) == 1 else "both"] += 1
        # Drain with random pops and pushes; some rounds flush a channel.
        for _ in range(400):
            if not any(bench.queues):
                break
            pops = [chan for chan in chans if rng.random() < 0.3]
            push = (rng.randrange(bench.channels), random_command(rng)) if rng.random() < 0.1 else None
            flushes = [rng.randrange(bench.channels)] if round_index % 5 == 4 and rng.random() < 0.01 else []
            await bench.cycle(push=push, pops=pops, flushes=flushes)
        await bench.settle()
        for chan in chans:
            if bench.queues[chan] and not bench.queues[chan][0].uncorrectable():
                bench.assert_head_clean(chan)
        for chan in chans:
            while bench.queues[chan]:
                await bench.cycle(pops=[chan])
        await bench.settle()
    await bench.final_check()
    assert seen["single"] > 100 and seen["both"] > 30 and seen["double"] > 30, seen
    assert seen["check_bit"] > 10, seen
    assert sum(bench.expected_reports) > 100, bench.expected_reports


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def head_upsets(dut):
    """An upset in the head register: one bit makes the head dirty in that
    cycle (corrected copy right), and the register is clean again in the next
    unless popped; counted once. Two bits in one half: head_ecc_err and dirty
    stay and the register keeps the word. A popped or flushed upset head is
    not written back."""
    bench = StoreBench(dut)
    await bench.start()
    rng = random.Random(40 + bench.depth)
    seen = {"kept": 0, "popped": 0, "flushed": 0, "double": 0}
    for round_index in range(150):
        chan = rng.randrange(bench.channels)
        await fill(bench, rng, [chan], rng.randrange(1, bench.depth + 1))
        half = rng.choice(HALVES)
        kind = round_index % 4
        if kind == 3:
            bits = rng.sample(range(CODE_BITS), 2)
            await bench.cycle(upsets=[lambda: bench.flip_head(chan, half, bits)])
            upset_word = clean_codeword(bench.queues[chan][0].cmd, half) ^ sum(1 << b for b in bits)
            for _ in range(rng.randrange(1, 5)):
                await bench.cycle()
                got = int(bench.head_handle(chan, half).value)
                assert got == upset_word, "an uncorrectable head register half was rewritten"
            seen["double"] += 1
            await bench.cycle(pops=[chan])
        else:
            bit = rng.randrange(CODE_BITS)
            pops = [chan] if kind == 1 else []
            flushes = [chan] if kind == 2 else []
            head = bench.queues[chan][0].cmd
            await bench.cycle(pops=pops, flushes=flushes,
                              upsets=[lambda: bench.flip_head(chan, half, [bit])])
            if kind == 0:
                bench.assert_head_clean(chan)
                seen["kept"] += 1
                # A second upset in the same half is again a single error.
                second = rng.choice([b for b in range(CODE_BITS) if b != bit])
                await bench.cycle(upsets=[lambda: bench.flip_head(chan, half, [second])])
                bench.assert_head_clean(chan)
            else:
                seen["popped" if kind == 1 else "flushed"] += 1
                if not bench.queues[chan]:
                    got = int(bench.head_handle(chan, half).value)
                    assert got != clean_codeword(head, half), "a popped or flushed head was written back"
        while bench.queues[chan]:
            await bench.cycle(pops=[chan])
        await bench.settle()
    await bench.final_check()
    assert min(seen.values()) > 20, seen


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def busy_push_ignored(dut):
    """A push into the store while the push buffer is busy (the front end
    should have held the bus) is ignored; a push to an empty FIFO in that
    cycle is taken. Built without the checkers, which assert against it."""
    bench = StoreBench(dut)
    await bench.start()
    bench.honour_busy = False
    rng = random.Random(50 + bench.depth)
    ignored = taken = 0
    for round_index in range(300):
        chan, target = rng.sample(range(bench.channels), 2)
        # The target holds one entry (its push would go to the store) or none.
        await fill(bench, rng, [chan, target] if round_index % 2 else [chan], 1)
        await bench.cycle(push=(chan, random_command(rng)))
        assert bench.expect_busy
        level = len(bench.queues[target])
        await bench.cycle(push=(target, random_command(rng)))
        if level == 0:
            taken += 1
            assert len(bench.queues[target]) == 1
        elif level < bench.depth:
            ignored += 1
            assert len(bench.queues[target]) == level, "a push into a busy store was taken"
        for other in range(bench.channels):
            while bench.queues[other]:
                await bench.cycle(pops=[other])
        await bench.settle()
    await bench.final_check()
    assert ignored > 50 and taken > 20, (ignored, taken)
