"""Top-level tests at a second parameter set: the kernels, a short random
stream, the element-wise and dot product cycle bound and the R = 256
gather/scatter cycle bound. The configuration comes from the runner's
parameters and is checked against the PARAMS register."""
import cocotb
import numpy as np

from gs_tb import SCATTER, gs_latency, random_words
from model import iv_model as ivm
from top_tb import (backdoor_elements, command, kernels, measure, new_env, random_stream,
                    record_target)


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


# NumPy forms of the element-wise operations (a = vs1, b = vs2, s = scalar),
# wrapped to the element width by the caller.
NUMPY_OPS = {ivm.OP_ADD: lambda a, b, s: a + b, ivm.OP_SUB: lambda a, b, s: a - b,
             ivm.OP_MUL: lambda a, b, s: a * b, ivm.OP_AXPY: lambda a, b, s: s * a + b}
AXPY_SCALAR = -5


def wrap(values, bits):
    """Two's complement modulo 2^bits."""
    half = 1 << (bits - 1)
    return (values + half) % (1 << bits) - half


def cycle_bound(figure, slots, scrub_interval):
    """The larger of the requirements' figure and S + ceil((S + 24) /
    (SCRUB_INTERVAL - 1)) + 24 (specification, "Targets")."""
    return max(figure, slots + -(-(slots + 24) // (scrub_interval - 1)) + 24)


def elementwise_layouts(nreg):
    """(name, R, vd, vs1, vs2, elements short of R whole registers). R = NREG / 2
    cannot have three separate groups: in place, or both sources one group
    (2R port slots, specification "Operations"); the partial tail takes the
    largest R with three separate groups."""
    half, third = nreg // 2, nreg // 3
    return (("in place", half, 0, 0, half, 0),
            ("shared sources", half, half, 0, 0, 0),
            ("", 256, 0, 256, 512, 0),
            ("partial tail", third, 0, third, 2 * third, 3))


async def load_random(env, nprng, groups):
    """Fresh random words in every register of the (head, registers) groups."""
    regs = sorted({head + k for head, count in groups for k in range(count)})
    await env.load_pool(dict(zip(regs, random_words(nprng, len(regs)))))


async def elementwise_latency(env, chan, nprng, op, ew16, layout):
    """One element-wise command alone: (kind, R, cycles, bound); its
    destination checked against NumPy, every register and pool word against
    the model."""
    name, regs, vd, vs1, vs2, short = layout
    bits, lanes = (16, 4) if ew16 else (8, 8)
    count = regs * lanes - short
    scalar = AXPY_SCALAR if op == ivm.OP_AXPY else 0
    await load_random(env, nprng, ((vd, regs), (vs1, regs), (vs2, regs)))
    first, second, want = (backdoor_elements(env, head, regs * lanes, bits)
                           for head in (vs1, vs2, vd))
    want[:count] = wrap(NUMPY_OPS[op](first[:count], second[:count], scalar), bits)
    slots = (2 if vs1 == vs2 else 3) * regs
    bound = cycle_bound(3 * regs + 24, slots, env.scrub_interval)
    kind = f"elementwise {ivm.OP_NAMES[op]} int{bits} {name}".rstrip()
    cycles = await measure(env, chan, command(op, vd=vd, vs1=vs1, vs2=vs2, count=count,
                                              ew16=ew16, scalar=scalar),
                           max_cycles=bound + 2_000)
    got = backdoor_elements(env, vd, regs * lanes, bits)
    if not np.array_equal(got, want):
        first_bad = int(np.flatnonzero(got != want)[0])
        raise AssertionError(f"{kind} R={regs}: element {first_bad} is {got[first_bad]}, "
                             f"NumPy {want[first_bad]}")
    env.stats["results checked against NumPy"] += 1
    await env.check_everything()
    return kind, regs, cycles, bound


async def dot_latency(env, chan, nprng, ew16, regs):
    """One dot product alone on R source registers: (kind, R, cycles, bound);
    the result against NumPy, every register and pool word against the model."""
    bits, lanes = (16, 4) if ew16 else (8, 8)
    vs1, vs2 = 0, regs
    vd = 0 if 2 * regs == env.nreg else env.nreg - 1
    await load_random(env, nprng, ((vs1, regs), (vs2, regs), (vd, 1)))
    first, second = (backdoor_elements(env, head, regs * lanes, bits) for head in (vs1, vs2))
    want = int(np.dot(first, second)) & ivm.WORD_MASK
    bound = cycle_bound(2 * regs + 24, 2 * regs, env.scrub_interval)
    kind = f"dot int{bits}"
    cycles = await measure(env, chan, command(ivm.OP_DOT, vd=vd, vs1=vs1, vs2=vs2,
                                              count=regs * lanes, ew16=ew16),
                           max_cycles=bound + 2_000)
    got = env.backdoor_word(vd)[0]
    if got != want:
        raise AssertionError(f"{kind} R={regs}: 0x{got:016x}, NumPy 0x{want:016x}")
    env.stats["results checked against NumPy"] += 1
    await env.check_everything()
    return kind, regs, cycles, bound


@cocotb.test()
async def test_params_latency_targets(dut):
    """Element-wise commands and dot products alone, with the scrubber running,
    from the CMD_HI acknowledge to the DONE IRQ, against the larger of the
    requirements' figure and S + ceil((S + 24) / (SCRUB_INTERVAL - 1)) + 24
    (S = 3R, 2R with both sources one group, dot product 2R)."""
    env = await new_env(dut)
    chan = env.channels - 1
    nprng = np.random.default_rng(71)
    failures = []

    async def body():
        await env.write(ivm.chan_addr(chan, ivm.IRQ_ENABLE), ivm.IRQ_DONE | ivm.IRQ_ERROR)
        cases = [(elementwise_latency, op, ew16, layout) for ew16 in (0, 1)
                 for op in NUMPY_OPS for layout in elementwise_layouts(env.nreg)]
        cases += [(dot_latency, ew16, regs) for ew16 in (0, 1) for regs in (env.nreg // 2, 256)]
        for run_case, *case in cases:
            kind, regs, cycles, bound = await run_case(env, chan, nprng, *case)
            record_target(f"{label(env)}{kind:37s} R={regs:3d}: {cycles:4d} cycles "
                          f"(target {bound})")
            if cycles > bound:
                failures.append(f"{kind} R={regs}: {cycles} > {bound}")

    await env.guarded(body(), 400_000)
    env.finish()
    assert not failures, "latency target missed: " + "; ".join(failures)
