"""Corner cases of sram_edac against sram_edac_model, beside the main tests:
a read's result that waits in its slot for earlier responses."""
import random

import cocotb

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
