"""cocotb tests of iv_tmr_reg: a single upset copy is voted away and repaired
one cycle later with mismatch_o high for exactly that cycle; en_i loads all
three copies; without en_i the voted value never changes."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_NS = 10
MAX_CYCLES = 20000
COPIES = ("copy_a_q", "copy_b_q", "copy_c_q")


def width_of(dut):
    return len(dut.d_i)


def reset_value_of(dut):
    return int(dut.RESET_VALUE.value)


async def setup(dut):
    """Clock, cycle watchdog and reset; returns at a falling edge, out of reset."""
    # Reset is asserted before the first evaluation, so no edge of the
    # random initial state is ever seen out of reset.
    dut.rst_ni.value = Immediate(0)
    dut.en_i.value = 0
    dut.d_i.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
    cocotb.start_soon(watchdog(dut))
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


async def watchdog(dut):
    for _ in range(MAX_CYCLES):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: test still running after {MAX_CYCLES} cycles")


def copies(dut):
    return [int(getattr(dut, name).value) for name in COPIES]


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def reset_value_test(dut):
    """All copies and the vote hold RESET_VALUE after reset, no mismatch."""
    await setup(dut)
    await ReadOnly()
    expected = reset_value_of(dut)
    assert copies(dut) == [expected] * 3, f"copies {copies(dut)} after reset, expected {expected:#x}"
    assert int(dut.q_o.value) == expected
    assert int(dut.mismatch_o.value) == 0


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def enable_loads_all_copies(dut):
    """en_i loads d_i into all three copies; the vote follows in the next cycle."""
    await setup(dut)
    rng = random.Random(1)
    width = width_of(dut)
    for _ in range(200):
        value = rng.getrandbits(width)
        dut.d_i.value = value
        dut.en_i.value = 1
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert copies(dut) == [value] * 3, f"copies {copies(dut)} after load of {value:#x}"
        assert int(dut.q_o.value) == value
        assert int(dut.mismatch_o.value) == 0
        await FallingEdge(dut.clk_i)
        dut.en_i.value = 0


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def hold_without_enable(dut):
    """With en_i low the voted value never changes, whatever d_i does."""
    await setup(dut)
    rng = random.Random(2)
    width = width_of(dut)
    held = rng.getrandbits(width)
    dut.d_i.value = held
    dut.en_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.en_i.value = 0
    for _ in range(2000):
        dut.d_i.value = rng.getrandbits(width)
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.q_o.value) == held, f"vote {int(dut.q_o.value):#x} changed without enable"
        assert copies(dut) == [held] * 3
        assert int(dut.mismatch_o.value) == 0
        await FallingEdge(dut.clk_i)


async def upset_one_copy(dut, rng, enable_in_upset_cycle):
    """Flip random bits of one random copy; check vote, pulse and repair."""
    width = width_of(dut)
    held = int(dut.q_o.value)
    victim = rng.randrange(3)
    if rng.random() < 0.5:
        flips = 1 << rng.randrange(width)
    else:
        flips = rng.getrandbits(width) or 1
    getattr(dut, COPIES[victim]).value = held ^ flips
    loaded = rng.getrandbits(width)
    dut.d_i.value = loaded
    dut.en_i.value = 1 if enable_in_upset_cycle else 0
    await ReadOnly()
    got = copies(dut)
    assert got[victim] == held ^ flips, "the upset did not reach the copy"
    assert int(dut.q_o.value) == held, (
        f"vote {int(dut.q_o.value):#x} with copy {COPIES[victim]} upset, expected {held:#x}")
    assert int(dut.mismatch_o.value) == 1, f"mismatch_o low with {COPIES[victim]} upset"
    await FallingEdge(dut.clk_i)
    await ReadOnly()
    expected = loaded if enable_in_upset_cycle else held
    assert copies(dut) == [expected] * 3, (
        f"copies {[hex(c) for c in copies(dut)]} one cycle after the upset, expected {expected:#x}")
    assert int(dut.q_o.value) == expected
    assert int(dut.mismatch_o.value) == 0, "mismatch_o high for more than one cycle"
    await FallingEdge(dut.clk_i)
    dut.en_i.value = 0


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def single_upset_repaired(dut):
    """An upset copy is outvoted, flagged for one cycle and repaired next cycle."""
    await setup(dut)
    rng = random.Random(3)
    width = width_of(dut)
    for trial in range(600):
        if trial % 5 == 0:
            dut.d_i.value = rng.getrandbits(width)
            dut.en_i.value = 1
            await FallingEdge(dut.clk_i)
            dut.en_i.value = 0
        await upset_one_copy(dut, rng, enable_in_upset_cycle=(trial % 3 == 0))


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def mismatch_exactly_one_cycle(dut):
    """mismatch_o is high in the upset cycle only, over a long idle stretch."""
    await setup(dut)
    rng = random.Random(4)
    width = width_of(dut)
    held = int(dut.q_o.value)
    pulses = []
    for cycle in range(400):
        upset_now = cycle % 37 == 5
        if upset_now:
            victim = rng.randrange(3)
            getattr(dut, COPIES[victim]).value = held ^ (1 << rng.randrange(width))
        await ReadOnly()
        if int(dut.mismatch_o.value):
            pulses.append(cycle)
        assert int(dut.q_o.value) == held
        await FallingEdge(dut.clk_i)
    expected = [cycle for cycle in range(400) if cycle % 37 == 5]
    assert pulses == expected, f"mismatch_o high in cycles {pulses}, expected {expected}"
