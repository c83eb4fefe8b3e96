"""Top-level tests of the pool port's bus window bound: window reads issued
back to back beside scatters, gathers whose source words are held, and a
seeded mix of a scatter with an ADD or a DOT; every read from acceptance to
ACK within the specification's 20 cycles, every result against the model."""
import random

import cocotb
import numpy as np

from gs_tb import GATHER, SCATTER, GsCase, PortUse, random_words
from model import iv_model as ivm
from params_tb import label
from top_tb import command, new_env, record_target

# Pool port: the request flop, a grant within 16 cycles, the read's three.
WINDOW_READ_BOUND = 1 + 16 + 3
# Operands (fit both parameter sets): the registers the window reads,
# scatter destination (gather destination), source, indices, and the other
# channel's sources and destination.
READ_REGS = range(0, 64)
GS_VD, GS_VS1, GS_VS2 = 100, 200, 300
OTHER_VS1, OTHER_VS2, OTHER_VD = 150, 440, 380
OTHER_REGS = 48


class WindowReads:
    """One pool window read at a time, each issued in the cycle after the
    previous one's response; the acceptance-to-ACK latency of every read."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.registers = [10]
        self.op = None
        self.running = False
        self.latencies = []            # cycles of each read
        self.late = []
        self.port = PortUse(env)
        env.cycle_hooks.append(self.on_cycle)

    def start(self, registers):
        self.registers = list(registers)
        self.running = True
        self._issue()

    async def stop(self):
        self.running = False
        await self.env.wait_until(lambda: self.op is None, 200, "the last window read")

    def _issue(self):
        self.op = self.env.submit(False, ivm.pool_addr(self.rng.choice(self.registers)))

    def on_cycle(self, cycle):
        self.port(cycle)
        op = self.op
        if op is None or op.kind is None:
            return
        self.op = None
        if op.kind != "ack":
            self.env.fail(f"{op}: {op.kind.upper()}")
            return
        cycles = op.resp_cycle - op.accept_cycle
        self.latencies.append(cycles)
        if cycles > WINDOW_READ_BOUND:
            self.late.append(f"{op} accepted at cycle {op.accept_cycle}: ACK after {cycles} "
                             f"cycles (port meanwhile: "
                             f"{self.port.summary(op.accept_cycle + 1, op.resp_cycle)})")
        if self.running:
            self._issue()


async def under_reads(env, reads, registers, pushes):
    """Push {chan: command}, stream window reads of `registers` until every
    one of them has retired, then check every register and the pool."""
    before = {chan: env.model.chan[chan].retired for chan in pushes}
    for chan, cmd in pushes.items():
        env.push_ops(chan, cmd)
    reads.start(registers)
    await env.wait_until(lambda: all(env.model.chan[chan].retired > count
                                     for chan, count in before.items()), 50_000,
                         "the commands to retire")
    await reads.stop()
    await env.check_everything()
    for chan in pushes:
        result = next(r for r in reversed(env.model.retirements) if r.chan == chan)
        assert result.kind == "done", f"channel {chan}: retired {result.kind} {result.err}"


def alternating_indices(count, lanes):
    """Element i to lane (i / 2) mod L of destination word i mod 2: every
    element ends a run, none needs a merge read past the first two."""
    return [(i % 2) * lanes + (i // 2) % lanes for i in range(count)]


def finish(env, reads, what, commands):
    worst = max(reads.latencies) if reads.latencies else None
    record_target(f"{label(env)}pool window read, acceptance to ACK, {what}: worst {worst} "
                  f"cycles over {len(reads.latencies)} reads, {commands} commands "
                  f"(bound {WINDOW_READ_BOUND})")
    env.finish()
    assert reads.latencies, "no window read was measured"
    assert not reads.late, (f"{len(reads.late)} window reads over {WINDOW_READ_BOUND} cycles: "
                            + "; ".join(reads.late[:3]))


async def load_sources(env, nprng):
    """Random words in the registers the window reads and in the other
    channel's sources."""
    for first, count in ((READ_REGS[0], len(READ_REGS)), (OTHER_VS1, OTHER_REGS),
                         (OTHER_VS2, OTHER_REGS)):
        await env.load_pool(dict(zip(range(first, first + count), random_words(nprng, count))))


@cocotb.test()
async def test_window_bound_scatter(dut):
    """An int8 scatter whose 128 indices alternate between destination words
    0 and 1 (s = 16) on channel 1, reads of register 10 back to back until it
    retires; then the int16 form and 256 int8 indices."""
    env = await new_env(dut)
    nprng = np.random.default_rng(91)
    reads = WindowReads(env, random.Random(91))

    async def body():
        await load_sources(env, nprng)
        for ew16, count in ((0, 128), (1, 128), (0, 256)):
            lanes = 4 if ew16 else 8
            case = GsCase(SCATTER, ew16, alternating_indices(count, lanes), 2 * lanes, GS_VD,
                          GS_VS1, GS_VS2, nprng, tag=0x51 + ew16)
            await case.load(env)
            await under_reads(env, reads, [10], {1: case.cmd()})
            case.check_numpy(env)

    await env.guarded(body(), 40_000)
    finish(env, reads, "scatter, indices alternating between two words", 3)


def held_word_indices(count, lanes, nprng, words_every):
    """Gather indices that stay on one source word for `words_every`
    elements (the held word serves them all), lanes random."""
    words = [(element // words_every) % 8 for element in range(count)]
    return [word * lanes + int(lane) for word, lane in zip(words, nprng.integers(0, lanes, count))]


@cocotb.test()
async def test_window_bound_gather(dut):
    """Gathers whose elements share their source word over many destination
    registers, so that write units follow each other with index reads only,
    alone and beside an int8 ADD on another channel (three port slots a
    register), under the same stream of reads of register 10."""
    env = await new_env(dut)
    nprng = np.random.default_rng(92)
    reads = WindowReads(env, random.Random(92))
    cases = 0

    async def body():
        nonlocal cases
        await load_sources(env, nprng)
        add = command(ivm.OP_ADD, vd=OTHER_VD, vs1=OTHER_VS1, vs2=OTHER_VS2, count=8 * OTHER_REGS,
                      tag=0x60)
        for ew16, count, words_every in ((1, 160, 160), (0, 320, 320), (1, 160, 16),
                                         (0, 320, 48)):
            lanes = 4 if ew16 else 8
            indices = held_word_indices(count, lanes, nprng, words_every)
            case = GsCase(GATHER, ew16, indices, 8 * lanes, GS_VD, GS_VS1, GS_VS2, nprng,
                          tag=0x61 + cases)
            for beside in ({}, {2: add}):
                await case.load(env)
                await under_reads(env, reads, [10], {1: case.cmd(), **beside})
                case.check_numpy(env)
                cases += 1 + len(beside)

    await env.guarded(body(), 40_000)
    finish(env, reads, "gathers on held source words", cases)


def mix_scatter(rng, nprng, tag):
    """A scatter of random width, count, destination length and index
    pattern: two alternating words, a few words in random order (both make
    one-element runs whose bases are forwarded), random with some out of
    range, all equal, short runs."""
    ew16 = rng.randrange(2)
    lanes = 4 if ew16 else 8
    count = rng.randint(4 * lanes, 256)
    dest_regs = rng.randint(2, 40)
    length = dest_regs * lanes - rng.randrange(lanes)
    pattern = rng.choice(["alternating", "few words", "random", "all-equal", "runs"])
    if pattern == "alternating":
        first = rng.randrange(dest_regs - 1)
        indices = [(first + i % 2) * lanes + (i // 2) % lanes for i in range(count)]
    elif pattern == "few words":
        words = rng.sample(range(dest_regs), min(dest_regs, rng.randint(2, 4)))
        indices = [rng.choice(words) * lanes + rng.randrange(lanes) for _ in range(count)]
    elif pattern == "random":
        indices = nprng.integers(0, length + max(1, length // 8), count)
    elif pattern == "all-equal":
        indices = [rng.randrange(length)] * count
    else:
        run = rng.randint(1, 6)
        words = nprng.integers(0, dest_regs, count // run + 1)
        indices = [int(words[i // run]) * lanes + rng.randrange(lanes) for i in range(count)]
    case = GsCase(SCATTER, ew16, indices, length, GS_VD, GS_VS1, GS_VS2, nprng, tag=tag)
    return case, pattern


def mix_other(rng, tag):
    """An ADD or a DOT of random width and length beside the scatter."""
    ew16 = rng.randrange(2)
    lanes = 4 if ew16 else 8
    count = rng.randint(8, OTHER_REGS) * lanes - rng.randrange(lanes)
    op = rng.choice([ivm.OP_ADD, ivm.OP_DOT])
    return command(op, ew16=ew16, vd=OTHER_VD, vs1=OTHER_VS1, vs2=OTHER_VS2, count=count,
                   tag=tag), ivm.OP_NAMES[op]


@cocotb.test()
async def test_window_bound_random_mix(dut):
    """Seeded rounds: a scatter on one channel and an ADD or a DOT on
    another, window reads of random unrelated registers back to back."""
    env = await new_env(dut)
    rng = random.Random(93)
    nprng = np.random.default_rng(93)
    reads = WindowReads(env, random.Random(193))
    rounds = 12

    async def body():
        await load_sources(env, nprng)
        for number in range(rounds):
            scatter_chan, other_chan = rng.sample(range(env.channels), 2)
            case, pattern = mix_scatter(rng, nprng, 0x70 + number)
            other, other_name = mix_other(rng, 0xA0 + number)
            await case.load(env)
            pushes = {scatter_chan: case.cmd(), other_chan: other}
            if rng.randrange(2):
                pushes = dict(reversed(list(pushes.items())))
            first = len(reads.latencies)
            await under_reads(env, reads, READ_REGS, pushes)
            case.check_numpy(env, what=f" (round {number})")
            dut._log.info(f"round {number}: {case.describe()} ({pattern}) on channel "
                          f"{scatter_chan}, {other_name} on {other_chan}: worst window read "
                          f"{max(reads.latencies[first:], default=None)} cycles")

    await env.guarded(body(), 100_000)
    finish(env, reads, "scatter beside an ADD or a DOT, random mix", 2 * rounds)
