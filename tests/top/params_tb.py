"""Top-level tests at a second parameter set: the kernels, a short random
stream and the R = 256 gather/scatter cycle bound. The configuration comes
from the runner's parameters and is checked against the PARAMS register."""
import cocotb

from gs_tb import SCATTER, gs_latency
from top_tb import kernels, new_env, random_stream


def label(env):
    return (f"[CHANNELS={env.channels} NREG={env.nreg} SLICE={env.slice_steps} "
            f"FIFO_DEPTH={env.fifo_depth} SCRUB_INTERVAL={env.scrub_interval}] ")


@cocotb.test()
async def test_params_kernels_int8(dut):
    await kernels(dut, 0)


@cocotb.test()
async def test_params_kernels_int16(dut):
    await kernels(dut, 1)


@cocotb.test()
async def test_params_random(dut):
    await random_stream(dut, 21, 80, 200)


def longest_case(op, ew16, pattern):
    """int8 scatter with random indices: the most port slots of any case (S
    near 4,800), so the most scrub slots inside it and the smallest margin;
    it is measured over three scrub phases."""
    return op == SCATTER and ew16 == 0 and pattern == "random"


@cocotb.test()
async def test_params_gs_latency_targets(dut):
    """R = 256 needs three 256-register operands (int8: 512 index registers):
    only the 1024-register pool holds them. Every case against the bound
    S + ceil((S + 24) / (SCRUB_INTERVAL - 1)) + 24; the int8 random scatter
    over three scrub phases, the others over two."""
    env = await new_env(dut)

    async def body():
        failures = await gs_latency(env, 256, 2, label(env), 69,
                                    lambda *case: not longest_case(*case))
        # The same seed draws the same index streams, whatever the selection.
        failures += await gs_latency(env, 256, 3, label(env), 69, longest_case)
        return failures

    failures = await env.guarded(body(), 300_000)
    env.finish()
    assert not failures, "gather/scatter cycle bound missed: " + "; ".join(failures)
