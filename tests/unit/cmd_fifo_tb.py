"""cocotb tests of iv_cmd_fifo: full, empty, level and head against a Python
queue under random push, pop and flush; ignored push when full and pop when
empty; single-bit upsets in stored payload corrected, double-bit detected."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_NS = 10
MAX_CYCLES = 40000
CMD_BITS = 128
HALF_BITS = 64
CODE_BITS = 72
# Payload storage, named from the RTL's declarations only to inject upsets:
# one 72-bit codeword per slot for command bits 63:0 and one for 127:64.
STORAGE = {"lo": "payload_lo_q", "hi": "payload_hi_q"}


async def watchdog(dut):
    for _ in range(MAX_CYCLES):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: test still running after {MAX_CYCLES} cycles")


class FifoBench:
    """Drives the FIFO at falling edges and checks it against a Python deque."""

    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.FIFO_DEPTH.value)
        self.queue = deque()
        # Entries with an uncorrectable upset: only their error flag is checked.
        self.corrupt = set()
        # Entries holding a corrected single-bit upset.
        self.flipped = set()

    async def start(self):
        dut = self.dut
        # Reset is asserted before the first evaluation, so no edge of the
        # random initial state is ever seen out of reset.
        dut.rst_ni.value = Immediate(0)
        self.idle()
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(watchdog(dut))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        await self.check()

    def idle(self):
        self.dut.fe_fifo_push_i.value = 0
        self.dut.fe_fifo_cmd_i.value = 0
        self.dut.sched_fifo_pop_i.value = 0
        self.dut.sched_fifo_flush_i.value = 0

    async def check(self):
        """Compare every output with the model (call at a falling edge)."""
        dut = self.dut
        await ReadOnly()
        level = len(self.queue)
        got_level = int(dut.fifo_fe_level_o.value)
        assert got_level == level, f"level {got_level}, expected {level}"
        assert int(dut.fifo_fe_full_o.value) == (level == self.depth), (
            f"full {int(dut.fifo_fe_full_o.value)} at level {level} of {self.depth}")
        assert int(dut.fifo_sched_head_valid_o.value) == (level > 0), (
            f"head_valid {int(dut.fifo_sched_head_valid_o.value)} at level {level}")
        if level:
            corrupt = self.queue[0] in self.corrupt
            got_err = int(dut.fifo_sched_head_ecc_err_o.value)
            assert got_err == int(corrupt), (
                f"head_ecc_err {got_err}, expected {int(corrupt)}"
                + (" (double-bit upset in the head)" if corrupt else ""))
            if not corrupt:
                got_head = int(dut.fifo_sched_head_o.value)
                assert got_head == self.queue[0], (
                    f"head {got_head:#034x}, expected {self.queue[0]:#034x}")
        assert int(dut.tmr_mismatch_o.value) == 0, "TMR mismatch without an upset"

    async def cycle(self, push=None, pop=False, flush=False):
        """One clock: apply the requests, update the model, check the outputs."""
        dut = self.dut
        await FallingEdge(dut.clk_i)  # leave the read-only phase of the last check
        self.idle()
        if push is not None:
            dut.fe_fifo_push_i.value = 1
            dut.fe_fifo_cmd_i.value = push
        dut.sched_fifo_pop_i.value = int(pop)
        dut.sched_fifo_flush_i.value = int(flush)
        await RisingEdge(dut.clk_i)
        if flush:
            self.corrupt.clear()
            self.flipped.clear()
            self.queue.clear()
        else:
            full_before = len(self.queue) == self.depth
            if pop and self.queue:
                popped = self.queue.popleft()
                self.corrupt.discard(popped)
                self.flipped.discard(popped)
            if push is not None and not full_before:
                self.queue.append(push)
        await FallingEdge(dut.clk_i)
        self.idle()
        await self.check()

    def slot_of(self, position):
        """Storage slot holding queue entry `position`, found by its contents."""
        # An entry may already hold an upset: match within two bits (random
        # 64-bit halves are much further apart than that).
        wanted = self.queue[position] & ((1 << HALF_BITS) - 1)
        slots = [slot for slot in range(self.depth)
                 if bin((int(self.dut.payload_lo_q[slot].value) ^ wanted)
                        & ((1 << HALF_BITS) - 1)).count("1") <= 2]
        assert len(slots) == 1, (
            f"entry {position} found in slots {slots}; queue "
            + " ".join(f"{entry & ((1 << HALF_BITS) - 1):#x}" for entry in self.queue) + "; storage "
            + " ".join(f"{int(self.dut.payload_lo_q[slot].value):#x}" for slot in range(self.depth)))
        return slots[0]

    def flip(self, slot, half, bit_positions):
        handle = getattr(self.dut, STORAGE[half])[slot]
        word = int(handle.value)
        for position in bit_positions:
            word ^= 1 << position
        handle.value = word


def random_command(rng):
    return rng.getrandbits(CMD_BITS)


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def random_traffic(dut):
    """Random legal push, pop and flush (the front end never pushes a full
    FIFO, the scheduler never pops an empty one) against a Python queue."""
    bench = FifoBench(dut)
    await bench.start()
    rng = random.Random(10 + bench.depth)
    seen_full = 0
    seen_both = 0
    for step in range(6000):
        phase = (step // 500) % 3  # fill-biased, drain-biased, balanced
        push_rate, pop_rate = [(0.8, 0.3), (0.3, 0.8), (0.5, 0.5)][phase]
        flush = rng.random() < 0.02
        level = len(bench.queue)
        push = random_command(rng) if (not flush and level < bench.depth
                                       and rng.random() < push_rate) else None
        pop = (not flush) and level > 0 and rng.random() < pop_rate
        seen_both += push is not None and pop
        await bench.cycle(push=push, pop=pop, flush=flush)
        seen_full += len(bench.queue) == bench.depth
    assert seen_full > 50, "random traffic hardly reached a full FIFO"
    assert seen_both > 50, "random traffic hardly pushed and popped together"


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def push_full_pop_empty_ignored(dut):
    """A push into a full FIFO and a pop of an empty one change nothing."""
    bench = FifoBench(dut)
    await bench.start()
    rng = random.Random(20 + bench.depth)
    for _ in range(40):
        for _ in range(rng.randrange(1, 4)):
            await bench.cycle(pop=True)  # empty: ignored
        while len(bench.queue) < bench.depth:
            await bench.cycle(push=random_command(rng))
        for _ in range(rng.randrange(1, 4)):
            await bench.cycle(push=random_command(rng))  # full: ignored
        while bench.queue:
            await bench.cycle(pop=True)


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def single_bit_flips_corrected(dut):
    """One flipped bit (data or check) in either half of any stored entry is
    corrected in the head, without an ECC error, and later entries are intact."""
    bench = FifoBench(dut)
    await bench.start()
    rng = random.Random(30 + bench.depth)
    for round_index in range(150):
        while len(bench.queue) < bench.depth:
            await bench.cycle(push=random_command(rng))
        await FallingEdge(dut.clk_i)
        for position in range(len(bench.queue)):
            # An entry takes one upset per half at most: a second would be a
            # double error.
            if bench.queue[position] not in bench.flipped and rng.random() < 0.7:
                bench.flipped.add(bench.queue[position])
                slot = bench.slot_of(position)
                halves = ["lo", "hi"] if rng.random() < 0.3 else [rng.choice(["lo", "hi"])]
                for half in halves:
                    bench.flip(slot, half, [rng.randrange(CODE_BITS)])
        await bench.check()
        # Drain some; a refill of a freed slot must not disturb the others.
        for _ in range(rng.randrange(1, bench.depth + 1)):
            room = len(bench.queue) < bench.depth
            push = random_command(rng) if room and rng.random() < 0.3 else None
            await bench.cycle(push=push, pop=True)
        if round_index % 10 == 9:
            await bench.cycle(flush=True)


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def double_bit_flip_detected(dut):
    """Two flipped bits in one half of an entry raise head_ecc_err while that
    entry is the head, and only then; the other entries stay intact."""
    bench = FifoBench(dut)
    await bench.start()
    rng = random.Random(40 + bench.depth)
    for _ in range(200):
        while len(bench.queue) < bench.depth:
            await bench.cycle(push=random_command(rng))
        await FallingEdge(dut.clk_i)
        victim = rng.randrange(bench.depth)
        half = rng.choice(["lo", "hi"])
        bench.flip(bench.slot_of(victim), half, rng.sample(range(CODE_BITS), 2))
        bench.corrupt.add(bench.queue[victim])
        await bench.check()
        while bench.queue:
            await bench.cycle(pop=True)
        assert not bench.corrupt, "a corrupted entry was never seen at the head"
