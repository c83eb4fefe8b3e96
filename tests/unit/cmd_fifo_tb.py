"""cocotb tests of iv_cmd_fifo: full, empty, level and head against a Python
queue under random push, pop and flush; ignored push when full and pop when
empty; single-bit upsets in stored payload corrected, double-bit detected;
the head entry held in a head register beside the payload array, a corrected
head written back into the head register, except when popped or flushed;
every corrected entry reported once on fifo_fe_corrected_o, a cycle later."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model import hsiao

CLOCK_NS = 10
MAX_CYCLES = 40000
CMD_BITS = 128
HALF_BITS = 64
CODE_BITS = 72
# Payload storage, named from the RTL's declarations only to inject upsets:
# one 72-bit codeword per array slot for command bits 63:0 and one for
# 127:64, and the head register's two codewords, which hold the head entry.
STORAGE = {"lo": "payload_lo_q", "hi": "payload_hi_q"}
HEAD_STORAGE = {"lo": "head_lo_q", "hi": "head_hi_q"}
# Storage name of the head register among the array slots.
HEAD = "head"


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
        # Bits flipped in each queued entry, per half: the bench's own record
        # of its upsets, from which the correction reports are predicted.
        self.upsets = {}
        self.expect_corrected = 0
        self.expected_reports = 0
        self.observed_reports = 0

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
        cocotb.start_soon(self.count_reports())
        await self.check()

    async def count_reports(self):
        """Count the correction reports, once per cycle (the output is a flop)."""
        while True:
            await FallingEdge(self.dut.clk_i)
            self.observed_reports += int(self.dut.fifo_fe_corrected_o.value)

    def idle(self):
        self.dut.fe_fifo_push_i.value = 0
        self.dut.fe_fifo_cmd_i.value = 0
        self.dut.sched_fifo_pop_i.value = 0
        self.dut.sched_fifo_flush_i.value = 0

    async def check(self):
        """Compare every output with the model (call at a falling edge)."""
        await ReadOnly()
        self.compare()

    def compare(self):
        """Compare every output with the model (in a read-only phase)."""
        dut = self.dut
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
        got = int(dut.fifo_fe_corrected_o.value)
        assert got == self.expect_corrected, (
            f"fifo_fe_corrected_o {got}, expected {self.expect_corrected}")

    async def cycle(self, push=None, pop=False, flush=False):
        """One clock: apply the requests, update the model, check the outputs."""
        dut = self.dut
        await self.idle_clock()  # leave the read-only phase of the last check
        self.idle()
        if push is not None:
            dut.fe_fifo_push_i.value = 1
            dut.fe_fifo_cmd_i.value = push
        dut.sched_fifo_pop_i.value = int(pop)
        dut.sched_fifo_flush_i.value = int(flush)
        await RisingEdge(dut.clk_i)
        self.clock_model(push, pop, flush)
        await FallingEdge(dut.clk_i)
        self.idle()
        await self.check()

    async def idle_clock(self):
        """Wait for the next falling edge; the rising edge before it had no
        requests, but a corrected head was still written back and reported."""
        await FallingEdge(self.dut.clk_i)
        self.clock_model(None, False, False)

    def clock_model(self, push, pop, flush):
        """Update the model for one clock edge with these requests."""
        # A head with single-bit upsets only is corrected: reported in the next
        # cycle unless flushed, and written back (its single-bit halves clean
        # again) unless popped or flushed.
        self.expect_corrected = 0
        if self.queue:
            masks = self.upsets.get(self.queue[0], {})
            weights = [bin(mask).count("1") for mask in masks.values()]
            correctable = any(weight == 1 for weight in weights)
            uncorrectable = any(weight >= 2 for weight in weights)
            if not flush:
                self.expect_corrected = int(correctable and not uncorrectable)
                self.expected_reports += self.expect_corrected
                if not pop:
                    for half in masks:
                        if bin(masks[half]).count("1") == 1:
                            masks[half] = 0
        if flush:
            # The entries go; a push accepted in the flush cycle (the FIFO was
            # not full) is kept as the only entry.
            full_before = len(self.queue) == self.depth
            self.upsets.clear()
            self.corrupt.clear()
            self.flipped.clear()
            self.queue.clear()
            if push is not None and not full_before:
                self.queue.append(push)
        else:
            full_before = len(self.queue) == self.depth
            if pop and self.queue:
                popped = self.queue.popleft()
                self.corrupt.discard(popped)
                self.flipped.discard(popped)
                self.upsets.pop(popped, None)
            if push is not None and not full_before:
                self.queue.append(push)

    async def writable(self):
        """From a read-only phase after a falling edge to a point still in the
        clock's low phase where upsets and requests can be applied."""
        await Timer(1, unit="ns")

    async def step(self, push=None, pop=False, flush=False, upsets=()):
        """One clock with no idle clock before it. Call in the low phase of the
        clock outside a read-only phase (after writable() or step()): apply the
        upsets (slot, half, bit positions) and requests, check the outputs
        before the edge, clock, update the model and check again after the
        falling edge; returns in the low phase, ready for the next step."""
        dut = self.dut
        for slot, half, bit_positions in upsets:
            self.flip(slot, half, bit_positions)
        self.idle()
        if push is not None:
            dut.fe_fifo_push_i.value = 1
            dut.fe_fifo_cmd_i.value = push
        dut.sched_fifo_pop_i.value = int(pop)
        dut.sched_fifo_flush_i.value = int(flush)
        await ReadOnly()
        self.compare()
        await RisingEdge(dut.clk_i)
        self.clock_model(push, pop, flush)
        await FallingEdge(dut.clk_i)
        self.idle()
        await ReadOnly()
        self.compare()
        await self.writable()

    def slot_of(self, position):
        """Storage holding queue entry `position`: the head register for the
        head, the array slot of an entry behind it."""
        return HEAD if position == 0 else self.array_slot_of(position)

    def array_slot_of(self, position):
        """Array slot holding queue entry `position`, found by its contents
        (the head's array copy is not read again once the head register has it)."""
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

    def handle(self, slot, half):
        """Signal of one half of an array slot or of the head register."""
        if slot == HEAD:
            return getattr(self.dut, HEAD_STORAGE[half])
        return getattr(self.dut, STORAGE[half])[slot]

    def stored(self, slot, half):
        """72-bit codeword held in one half of a storage slot (or the head register)."""
        return int(self.handle(slot, half).value)

    def assert_storage_clean(self, skip=()):
        """Every queued entry's storage (the head register for the head)
        holds the Hsiao encoding of its halves (entries in `skip` are left out)."""
        for position, entry in enumerate(self.queue):
            if entry in skip:
                continue
            slot = self.slot_of(position)
            for half in ("lo", "hi"):
                got = self.stored(slot, half)
                want = clean_codeword(entry, half)
                assert got == want, (
                    f"entry {position} (slot {slot}) {half} half stores {got:#020x}, "
                    f"expected the encoding {want:#020x} (bits {got ^ want:#x} differ)")

    def entry_in_slot(self, slot):
        """The queued entry stored in `slot`, or None for a free slot and for
        the head's array copy (the head register holds the head)."""
        if slot == HEAD and not self.queue:
            return None
        stored = {half: self.stored(slot, half) & ((1 << HALF_BITS) - 1) for half in ("lo", "hi")}
        for entry in (self.queue[0],) if slot == HEAD else list(self.queue)[1:]:
            distance = sum(bin(stored[half] ^ half_data(entry, half)).count("1")
                           for half in ("lo", "hi"))
            # Upsets change a few bits; another random entry differs in about 64.
            if distance <= 4:
                return entry
        return None

    def flip(self, slot, half, bit_positions):
        entry = self.entry_in_slot(slot)
        handle = self.handle(slot, half)
        word = int(handle.value)
        for position in bit_positions:
            word ^= 1 << position
        handle.value = word
        if entry is not None:
            masks = self.upsets.setdefault(entry, {"lo": 0, "hi": 0})
            masks[half] ^= bit_mask(bit_positions)


def random_command(rng):
    return rng.getrandbits(CMD_BITS)


def half_data(entry, half):
    """Command bits 63:0 (lo) or 127:64 (hi) of an entry."""
    shift = HALF_BITS if half == "hi" else 0
    return (entry >> shift) & ((1 << HALF_BITS) - 1)


def clean_codeword(entry, half):
    """Hsiao codeword that one half of an entry is stored as, from the model."""
    return hsiao.encode(half_data(entry, half))


def other_half(half):
    return "hi" if half == "lo" else "lo"


def bit_mask(bit_positions):
    mask = 0
    for position in bit_positions:
        mask |= 1 << position
    return mask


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
        await bench.idle_clock()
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
        await bench.idle_clock()
        victim = rng.randrange(bench.depth)
        half = rng.choice(["lo", "hi"])
        bench.flip(bench.slot_of(victim), half, rng.sample(range(CODE_BITS), 2))
        bench.corrupt.add(bench.queue[victim])
        await bench.check()
        while bench.queue:
            await bench.cycle(pop=True)
        assert not bench.corrupt, "a corrupted entry was never seen at the head"


def maybe_push(bench, rng, rate=0.5):
    """A random command if the FIFO has room and the dice say so."""
    if len(bench.queue) < bench.depth and rng.random() < rate:
        return random_command(rng)
    return None


async def fill_to(bench, rng, level):
    """Push fresh commands (one idle clock between requests) up to `level`,
    then return in the low phase of the clock, ready for step()."""
    while len(bench.queue) < level:
        await bench.cycle(push=random_command(rng))
    await bench.writable()


async def drain_some(bench, rng, pops):
    """Pop up to `pops` entries back to back, with random pushes."""
    for _ in range(pops):
        if not bench.queue:
            break
        await bench.step(push=maybe_push(bench, rng, 0.3), pop=True)


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def head_single_upset_written_back(dut):
    """A single-bit upset in the head is written back corrected in the next
    cycle: the head register holds the Hsiao encoding again, so a second upset in the
    same half one or more cycles later is still corrected, not a double error."""
    bench = FifoBench(dut)
    await bench.start()
    await bench.writable()
    rng = random.Random(50 + bench.depth)
    seen = {"push_in_repair": 0, "late_second": 0, "check_bit": 0}
    for round_index in range(160):
        level = bench.depth if rng.random() < 0.4 else rng.randrange(1, bench.depth + 1)
        await fill_to(bench, rng, level)
        bench.assert_storage_clean()
        half = ("lo", "hi")[round_index % 2]
        slot = bench.slot_of(0)
        head = bench.queue[0]
        clean = clean_codeword(head, half)
        first, second = rng.sample(range(CODE_BITS), 2)
        seen["check_bit"] += first >= hsiao.DATA_BITS
        # The upset cycle: the head decodes correctly at once; a push into
        # another slot in the same cycle must not stop the write-back.
        push = maybe_push(bench, rng, 0.8)
        seen["push_in_repair"] += push is not None
        await bench.step(push=push, upsets=[(slot, half, [first])])
        got = bench.stored(slot, half)
        assert got == clean, (
            f"{half} half of the head (slot {slot}) holds {got:#020x} one cycle after a "
            f"single-bit upset of bit {first}, expected the corrected encoding {clean:#020x}")
        bench.assert_storage_clean()
        # One or more further cycles, with random pushes, before the second upset.
        extra = rng.randrange(0, 4)
        seen["late_second"] += extra > 0
        for _ in range(extra):
            await bench.step(push=maybe_push(bench, rng))
            bench.assert_storage_clean()
        # Were the first upset still stored, this would be a double error
        # (head_ecc_err raised) and the head would not decode; step() checks both.
        await bench.step(upsets=[(slot, half, [second])])
        got = bench.stored(slot, half)
        assert got == clean, (
            f"{half} half of the head (slot {slot}) holds {got:#020x} one cycle after a "
            f"second single-bit upset of bit {second}, expected {clean:#020x}")
        bench.assert_storage_clean()
        await drain_some(bench, rng, rng.randrange(1, bench.depth + 1))
    assert seen["push_in_repair"] > 20, f"too few pushes in a repair cycle: {seen}"
    assert seen["late_second"] > 20, f"too few second upsets after a wait: {seen}"
    assert seen["check_bit"] > 5, f"too few first upsets in check bits: {seen}"


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def behind_head_upset_repaired_at_head(dut):
    """A single-bit upset in an entry behind the head stays in its slot while
    the entry waits, comes with it into the head register when it reaches the
    head, and is written back there in the cycle after."""
    bench = FifoBench(dut)
    await bench.start()
    await bench.writable()
    rng = random.Random(60 + bench.depth)
    repaired = 0
    for _ in range(120):
        level = bench.depth if rng.random() < 0.5 else rng.randrange(2, bench.depth + 1)
        await fill_to(bench, rng, level)
        position = rng.randrange(1, len(bench.queue))
        victim = bench.queue[position]
        slot = bench.slot_of(position)
        halves = ["lo", "hi"] if rng.random() < 0.3 else [rng.choice(["lo", "hi"])]
        upsets = {half: [rng.randrange(CODE_BITS)] for half in halves}
        flipped = {half: clean_codeword(victim, half) ^ bit_mask(bits)
                   for half, bits in upsets.items()}

        def assert_victim_unrepaired(when, where=slot):
            for half, want in flipped.items():
                got = bench.stored(where, half)
                assert got == want, (
                    f"entry behind the head ({where} slot, {half} half) holds {got:#020x} "
                    f"{when}, expected its upset word {want:#020x} left alone")

        await bench.step(upsets=[(slot, half, bits) for half, bits in upsets.items()])
        assert_victim_unrepaired("one cycle after its upset")
        for _ in range(rng.randrange(0, 3)):
            await bench.step(push=maybe_push(bench, rng))
            assert_victim_unrepaired("while it waits behind the head")
        # Pop back to back until the victim is the head.
        while bench.queue[0] != victim:
            await bench.step(push=maybe_push(bench, rng, 0.3), pop=True)
            if bench.queue[0] != victim:
                assert_victim_unrepaired("while it waits behind the head")
        assert_victim_unrepaired("in its first cycle as the head", bench.slot_of(0))
        bench.assert_storage_clean(skip={victim})
        await bench.step(push=maybe_push(bench, rng))
        bench.assert_storage_clean()
        # The array copy is not read again and keeps the upset.
        assert_victim_unrepaired("once the head register holds it")
        # A second upset in the same half of the head register is again a
        # single error.
        half = rng.choice(halves)
        first_bit = upsets[half][0]
        second_bit = rng.choice([bit for bit in range(CODE_BITS) if bit != first_bit])
        await bench.step(upsets=[(bench.slot_of(0), half, [second_bit])])
        bench.assert_storage_clean()
        repaired += 1
        await drain_some(bench, rng, rng.randrange(1, bench.depth + 1))
    assert repaired == 120


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def head_upset_popped_or_flushed_not_written_back(dut):
    """An upset head popped or flushed in its upset cycle is not written back:
    the head register takes the next head (or, left empty, not the corrected
    word), the head's array copy keeps its word as pushed until a push stores
    fresh data there, and the following entries and pushes are intact."""
    bench = FifoBench(dut)
    await bench.start()
    await bench.writable()
    rng = random.Random(70 + bench.depth)
    seen = {"pop": 0, "flush": 0, "pop_when_full": 0, "pop_and_push": 0}
    for round_index in range(160):
        level = bench.depth if rng.random() < 0.5 else rng.randrange(1, bench.depth + 1)
        await fill_to(bench, rng, level)
        bench.assert_storage_clean()
        slot = bench.slot_of(0)
        array_slot = bench.array_slot_of(0)
        head = bench.queue[0]
        halves = ["lo", "hi"] if rng.random() < 0.3 else [rng.choice(["lo", "hi"])]
        upsets = {half: [rng.randrange(CODE_BITS)] for half in halves}
        # The upsets hit the head register; the array copy stays as pushed.
        freed = {half: clean_codeword(head, half) for half in ("lo", "hi")}
        flush = round_index % 4 == 3
        if flush:
            seen["flush"] += 1
            await bench.step(flush=True,
                             upsets=[(slot, half, bits) for half, bits in upsets.items()])
        else:
            seen["pop"] += 1
            seen["pop_when_full"] += len(bench.queue) == bench.depth
            push = maybe_push(bench, rng)
            seen["pop_and_push"] += push is not None
            await bench.step(push=push, pop=True,
                             upsets=[(slot, half, bits) for half, bits in upsets.items()])
        assert head not in bench.queue
        if not bench.queue:
            # Nothing to take: the register may hold anything but the
            # corrected head, which would be a write-back.
            for half in halves:
                got = bench.stored(slot, half)
                assert got != clean_codeword(head, half), (
                    f"head register {half} half holds the corrected word {got:#020x} of the "
                    f"{'flushed' if flush else 'popped'} head (no write-back after a pop or flush)")

        def assert_freed_untouched(when):
            for half, want in freed.items():
                got = bench.stored(array_slot, half)
                assert got == want, (
                    f"array slot {array_slot} of the {'flushed' if flush else 'popped'} head, "
                    f"{half} half, holds {got:#020x} {when}, expected its word as pushed "
                    f"{want:#020x} (no write into the array after a pop or flush)")

        assert_freed_untouched("one cycle after the pop or flush")
        bench.assert_storage_clean()
        # Refill back to back (the freed slot is taken by one of these pushes
        # when the FIFO fills); a late write-back would corrupt that entry.
        while len(bench.queue) < bench.depth:
            slot_free = all(bench.array_slot_of(position) != array_slot
                            for position in range(len(bench.queue)))
            if slot_free:
                assert_freed_untouched("while the slot is free")
            await bench.step(push=random_command(rng))
            bench.assert_storage_clean()
        # Drain back to back: every head decodes with no ECC error.
        await drain_some(bench, rng, rng.randrange(1, bench.depth + 1))
    assert seen["pop_when_full"] > 20, f"too few pops of a full FIFO: {seen}"
    assert seen["pop_and_push"] > 10, f"too few pops with a push: {seen}"
    assert seen["flush"] >= 40, f"too few flushes: {seen}"


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def head_double_upset_not_written_back(dut):
    """A double-bit upset in one half of the head stays uncorrectable: its
    storage (the array slot behind the head, then the head register, or the
    head register at once) keeps the upset word (never rewritten into a wrong
    codeword) and head_ecc_err stays raised for as long as the entry is the head."""
    bench = FifoBench(dut)
    await bench.start()
    await bench.writable()
    rng = random.Random(80 + bench.depth)
    for _ in range(150):
        level = bench.depth if rng.random() < 0.4 else rng.randrange(1, bench.depth + 1)
        await fill_to(bench, rng, level)
        position = rng.randrange(len(bench.queue)) if rng.random() < 0.3 else 0
        victim = bench.queue[position]
        slot = bench.slot_of(position)
        array_slot = bench.array_slot_of(position)
        half = rng.choice(["lo", "hi"])
        bits = rng.sample(range(CODE_BITS), 2)
        upset_word = clean_codeword(victim, half) ^ bit_mask(bits)
        other_word = clean_codeword(victim, other_half(half))
        # The head's array copy is not read again: an upset of the head
        # register leaves it as pushed, one behind the head stays in it.
        array_word = clean_codeword(victim, half) if slot == HEAD else upset_word

        def assert_victim_kept(when, where, want=upset_word):
            got = bench.stored(where, half)
            assert got == want, (
                f"{where} slot {half} half with a double-bit upset (bits {bits}) holds "
                f"{got:#020x} {when}, expected {want:#020x} unchanged")
            got = bench.stored(where, other_half(half))
            assert got == other_word, (
                f"{where} slot clean {other_half(half)} half holds {got:#020x} {when}, "
                f"expected {other_word:#020x}")

        bench.corrupt.add(victim)
        await bench.step(upsets=[(slot, half, bits)])
        assert_victim_kept("one cycle after the upset", slot)
        while bench.queue[0] != victim:
            await bench.step(push=maybe_push(bench, rng, 0.3), pop=True)
            assert_victim_kept("while it waits behind the head",
                               bench.slot_of(bench.queue.index(victim)))
            assert_victim_kept("while it waits behind the head", array_slot, array_word)
        # Several cycles as the head: step() checks head_ecc_err each cycle.
        for _ in range(rng.randrange(1, 5)):
            await bench.step(push=maybe_push(bench, rng))
            assert_victim_kept("while it is the head", HEAD)
            assert_victim_kept("while it is the head", array_slot, array_word)
            bench.assert_storage_clean(skip={victim})
        await bench.step(pop=True)
        assert victim not in bench.corrupt
        assert_victim_kept("one cycle after its pop", array_slot, array_word)
        bench.assert_storage_clean()
        await drain_some(bench, rng, rng.randrange(0, bench.depth + 1))


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def corrected_entries_reported_once(dut):
    """Single-bit upsets in entries behind the head are reported once each, in
    the cycle after the entry reaches the head, whether it is then written back
    or popped at once; double-bit upsets are uncorrectable and not reported;
    entries flushed before they are corrected are not reported."""
    bench = FifoBench(dut)
    await bench.start()
    await bench.writable()
    rng = random.Random(90 + bench.depth)
    single_victims = 0
    reported_victims = 0
    seen = {"double": 0, "flushed": 0, "popped_at_once": 0, "both_halves": 0}
    # Shallow FIFOs hold fewer entries behind the head: more rounds.
    for round_index in range(max(150, 450 // (bench.depth - 1))):
        await fill_to(bench, rng, bench.depth if rng.random() < 0.6 else
                      rng.randrange(2, bench.depth + 1))
        victims = {}
        for position in range(1, len(bench.queue)):
            if rng.random() < 0.6:
                entry = bench.queue[position]
                slot = bench.slot_of(position)
                if rng.random() < 0.25:
                    half = rng.choice(["lo", "hi"])
                    bench.flip(slot, half, rng.sample(range(CODE_BITS), 2))
                    bench.corrupt.add(entry)
                    victims[entry] = "double"
                    seen["double"] += 1
                else:
                    halves = ["lo", "hi"] if rng.random() < 0.3 else [rng.choice(["lo", "hi"])]
                    seen["both_halves"] += len(halves) == 2
                    for half in halves:
                        bench.flip(slot, half, [rng.randrange(CODE_BITS)])
                    victims[entry] = "single"
                    single_victims += 1
        before = bench.expected_reports
        flush_round = round_index % 6 == 5
        # Drain: some heads wait (written back), some leave in their first
        # cycle as the head (reported at the pop), pushes keep coming.
        while bench.queue:
            head = bench.queue[0]
            if flush_round and rng.random() < 0.3:
                seen["flushed"] += sum(1 for entry in bench.queue
                                       if victims.get(entry) == "single")
                await bench.step(flush=True)
                break
            pop_now = rng.random() < 0.5
            seen["popped_at_once"] += pop_now and victims.get(head) == "single"
            await bench.step(push=maybe_push(bench, rng, 0.2), pop=pop_now)
            while pop_now is False and bench.queue and bench.queue[0] == head:
                await bench.step(pop=rng.random() < 0.5)
            if victims.get(head) == "single":
                reported_victims += 1
        await bench.step()
        # Fresh pushes during the drain carry no upsets: every report this
        # round belongs to a victim that reached the head.
        assert bench.expected_reports - before <= len(victims), "more reports than victims"
        bench.corrupt.clear()
    await bench.step()
    assert bench.observed_reports == bench.expected_reports, (
        f"{bench.observed_reports} correction reports, expected {bench.expected_reports}")
    assert bench.expected_reports == reported_victims, (
        f"model predicts {bench.expected_reports} reports for {reported_victims} single-bit "
        "victims that reached the head")
    assert reported_victims > 100 and seen["double"] > 30, (reported_victims, seen)
    assert seen["popped_at_once"] > 20 and seen["both_halves"] > 20, seen


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def push_during_flush_kept(dut):
    """A push in the cycle of a flush is kept as the only entry, at every level
    below full, with pushes and pops back to back around it; the entry behind
    it and a corrected upset in it behave as in any other slot."""
    bench = FifoBench(dut)
    await bench.start()
    await bench.writable()
    rng = random.Random(110 + bench.depth)
    seen = {level: 0 for level in range(bench.depth)}
    for round_index in range(40 * bench.depth):
        level = round_index % bench.depth
        await fill_to(bench, rng, level)
        seen[level] += 1
        kept = random_command(rng)
        # The cycle before: a push, a pop or nothing, back to back with the flush.
        before = rng.choice(("push", "pop", "idle"))
        if before == "push" and len(bench.queue) < bench.depth - 1:
            await bench.step(push=random_command(rng))
        elif before == "pop" and bench.queue:
            await bench.step(pop=True)
        await bench.step(push=kept, flush=True)
        assert list(bench.queue) == [kept]
        bench.assert_storage_clean()
        # Back to back after it: a push behind it, then a corrected upset in
        # the kept entry while it is the head.
        await bench.step(push=random_command(rng))
        if rng.random() < 0.5:
            await bench.step(upsets=[(bench.slot_of(0), rng.choice(["lo", "hi"]),
                                      [rng.randrange(CODE_BITS)])])
        while bench.queue:
            await bench.step(pop=True)
    assert all(count >= 40 for count in seen.values()), seen
