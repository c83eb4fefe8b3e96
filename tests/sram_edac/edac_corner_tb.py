"""Corner cases of sram_edac against sram_edac_model, beside the main tests:
a read's result that waits in its slot for earlier responses, and a due scrub
read meeting a bus request at an idle boundary."""
import random

import cocotb
from cocotb.triggers import NextTimeStep, ReadOnly, RisingEdge

import sram_edac_model as sem
from edac_env import EdacEnv

# HOLD = 0 settings (SETUP, RDWAIT, WRWIDTH, HOLD, TA_RW, TA_BANK): a bus
# read's write-back parks the operation already begun behind it.
HOLD0 = [(1, 0, 1, 0, 0, 0), (1, 0, 2, 0, 1, 0), (2, 1, 1, 0, 0, 1), (1, 1, 1, 0, 1, 1)]


def timing(values):
    return dict(zip(("setup", "rdwait", "wrwidth", "hold", "ta_rw", "ta_bank"), values))


@cocotb.test()
async def test_read_result_waits_in_slot(dut):
    """A read whose result comes while earlier requests are still unanswered
    (specification, Internals, Request queue: the result is stored in its slot
    and answered in order). Back-to-back: a correctable read (its write-back parks the
    next read), a second read, up to two requests answered at decode (SEL = 0
    writes, unmapped or protected), and a third read; every response, the
    log and the SRAM against the model."""
    env = EdacEnv(dut, seed=7)
    await env.start()
    rng = random.Random(7000 + cocotb.RANDOM_SEED)
    assert env.depth == 4, "needs a four-entry request queue"
    words = [env.word(0, 100 + i) for i in range(24)]
    protected = env.word(0, 99)

    async def body():
        await env.set_timing(sem.MIN_TIMING)
        await env.fill(words + [protected], rng)
        await env.reg_write(sem.WP0_START, protected)
        await env.reg_write(sem.WP0_END, protected)
        await env.reg_write(sem.WP_CTRL, 1)
        for values in HOLD0:
            await env.set_timing(timing(values))
            for trial in range(12):
                first, second, third = rng.sample(words, 3)
                if trial % 3 != 2:
                    env.flip(first, 1 << rng.randrange(39))
                env.submit("mem", False, first)
                env.submit("mem", False, second)
                for _ in range(trial % 3 + (trial // 6)):
                    kind = rng.choice(["sel0", "unmapped", "protected"])
                    if kind == "sel0":
                        env.submit("mem", True, rng.choice(words), rng.getrandbits(32), 0)
                    elif kind == "unmapped" and env.banks < 4:
                        env.submit("mem", False, env.banks << env.addr_w | rng.getrandbits(env.addr_w))
                    else:
                        env.submit("mem", True, protected, rng.getrandbits(32))
                env.submit("mem", False, third)
                await env.drain()
            await env.checkpoint()

    await env.guarded(body(), 40_000)


@cocotb.test()
async def test_scrub_due_at_idle_boundary(dut):
    """A due scrub read goes ahead of a bus request that reaches the idle
    sequencer at the same boundary (specification, Pin sequencer: a due scrub
    read before the queue head unless the last operation was a scrub read);
    the bound checker asserts the order. Single reads at every offset from
    the scrub period, each issued after the previous answer."""
    env = EdacEnv(dut, seed=8)
    await env.start()
    rng = random.Random(8000 + cocotb.RANDOM_SEED)
    words = [env.word(0, 200 + i) for i in range(8)]
    interval = 16

    async def body():
        await env.set_timing(sem.MIN_TIMING)
        await env.fill(words, rng)
        await env.reg_write(sem.SCRUB_START, words[0])
        await env.reg_write(sem.SCRUB_END, words[-1])
        await env.reg_write(sem.SCRUB_INTERVAL, interval)
        await env.reg_write(sem.CTRL, 0x7)
        # A scrub read shows on the pins as a chip select with no bus request
        # outstanding; the next falls due SCRUB_INTERVAL cycles after it.
        # Reads are issued at every offset around that due cycle.
        all_high = (1 << env.banks) - 1
        for round_index in range(3):
            for offset in range(interval - 6, interval + 3):
                while True:
                    await RisingEdge(dut.clk_i)
                    await ReadOnly()
                    if int(dut.u_dut.sram_ce_n_o.value) != all_high and env.mem.idle():
                        break
                await NextTimeStep()
                await env.cycles(offset - round_index % 2)
                await env.mem_read(rng.choice(words))
        await env.reg_write(sem.CTRL, 0x3)
        await env.quiesce()
        # The scrubber's position depends on cycle-exact due times, which the
        # model does not predict; every other register is checked.
        await env.check_registers([offset for offset in sorted(sem.REG_NAMES)
                                   if offset not in (sem.SCRUB_STATUS, sem.SCRUB_PASSES)])
        env.check_memory()
        env.check_protocol()

    await env.guarded(body(), 20_000)
