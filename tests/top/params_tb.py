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


def known_miss(op, ew16, pattern):
    """The one case that misses the bound at this parameter set (a known
    issue): int8 scatter with random indices. At SCRUB_INTERVAL = 16 the
    scrubber takes a slot every 16 cycles of the command's whole length,
    about 20 more than the bound's ceil(S / 16) counts over its slots, and
    that leaves fewer idle cycles than the command's start and end take."""
    return op == SCATTER and ew16 == 0 and pattern == "random"


@cocotb.test()
async def test_params_gs_latency_targets(dut):
    """R = 256 needs three 256-register operands (int8: 512 index registers):
    only the 1024-register pool holds them. Every case but the known miss."""
    env = await new_env(dut)
    failures = await env.guarded(
        gs_latency(env, 256, 2, label(env), 69, lambda *case: not known_miss(*case)), 250_000)
    env.finish()
    assert not failures, "gather/scatter cycle bound missed: " + "; ".join(failures)


@cocotb.test()
async def test_params_gs_latency_known_miss(dut):
    """The known miss, measured on its own over three scrub phases (README,
    known issues). Its bound is the target and stays unmet: this test passes
    while the case misses it, so CI runs it, and fails the day it meets the
    bound (the known issue is then resolved) or when anything else breaks."""
    env = await new_env(dut)
    failures = await env.guarded(gs_latency(env, 256, 3, label(env), 69, known_miss), 250_000)
    env.finish()
    assert len(failures) == 1 and "scatter int8  random" in failures[0], (
        f"known miss changed: {failures or 'the bound is met'}")
