"""Top-level test of STATUS.STATE against FIFO_LEVEL: STATUS polled one read
a cycle across retirements with commands queued (after a completed command,
a zero-count command and a RESUME), a FLUSH, on one channel and on several
at once; the final registers and pool against the model."""
from collections import deque

import cocotb
import numpy as np

from gs_tb import random_words
from model import iv_model as ivm
from tb_env import SETTLE
from top_tb import command, new_env

STATE_NAMES = {ivm.CH_IDLE: "idle", ivm.CH_WAITING: "waiting", ivm.CH_ACTIVE: "active",
               ivm.CH_ABORTING: "aborting", ivm.CH_HALTED: "halted"}
SOURCES = 64                  # registers 0..63: random data every command reads
REGION = 40                   # destination registers of a channel, from 64 on
SHORT, LONG = 16, 8 * 24      # int8 element counts: 2 and 24 registers
# Commands queued behind a long running one (Z: zero count, A: short ADD),
# and a halted channel's full FIFO, by FIFO_DEPTH.
FOLLOW = "ZAZZAAAA"
FULL = {2: "ZA", 4: "AZZA", 8: "AZAZZAAA"}


def status_fields(word):
    """(STATE, FIFO_LEVEL, FIFO_FULL) of a STATUS word."""
    return word & 0x7, word >> 12 & 0xF, word >> 16 & 1


class StatusPoller:
    """Keeps one STATUS read of the polled channels queued, so that the bus
    master issues one every cycle (round-robin over the channels), and checks
    every answer: the fields against each other at once, and against the
    model's view of the channel in the cycles around the read. A channel in
    resume_on_halt gets a RESUME in the cycle after a read shows it HALTED."""

    def __init__(self, env):
        self.env = env
        self.channels = []
        self.turn = 0
        self.pending = None
        self.inflight = deque()        # (op, chan) submitted, not answered
        self.answered = deque()        # (op, chan) answered, model check to come
        self.polls = []                # (op, chan) of the current phase
        self.crossings = []            # (cycle, chan): a command queued behind may start
        self.resumes = []              # (op, chan): RESUME writes of the poller
        self.view = {}                 # cycle -> per channel (level, halted, started)
        self.resume_on_halt = set()
        self.checked = 0
        env.cycle_hooks.append(self.on_cycle)
        env.retire_hooks.append(self.on_retire)

    def begin(self, channels):
        self.channels = list(channels)
        self.polls = []
        self.crossings = []
        self.resumes = []

    async def end(self):
        """Stop polling; finish the checks of the phase."""
        self.channels = []
        await self.env.drain()
        await self.env.cycles(SETTLE + 1)
        while self.answered:
            self._check_model(*self.answered.popleft())
        self._check_coverage()
        self.env.raise_if_failed()

    def on_retire(self, cycle, chan, result):
        ch = self.env.model.chan[chan]
        if chan in self.channels and ch.fifo and not ch.halted:
            self.crossings.append((cycle, chan))

    def on_cycle(self, cycle):
        env = self.env
        self.view[cycle] = [(len(ch.fifo), ch.halted, ch.head_started) for ch in env.model.chan]
        while self.inflight and self.inflight[0][0].kind is not None:
            op, chan = self.inflight.popleft()
            if op.kind != "ack":
                env.fail(f"channel {chan} STATUS read: {op.kind.upper()}")
                continue
            self._check_word(op, chan)
            self.answered.append((op, chan))
            if chan in self.resume_on_halt and op.data & 0x7 == ivm.CH_HALTED:
                self.resume_on_halt.discard(chan)
                self.resumes.append(
                    (env.submit(True, ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_RESUME), chan))
        while self.answered and self.answered[0][0].accept_cycle + SETTLE <= cycle:
            self._check_model(*self.answered.popleft())
        if self.channels and (self.pending is None or self.pending.accept_cycle is not None):
            chan = self.channels[self.turn % len(self.channels)]
            self.turn += 1
            self.pending = env.submit(False, ivm.chan_addr(chan, ivm.STATUS))
            self.inflight.append((self.pending, chan))
            self.polls.append((self.pending, chan))

    def _where(self, op, chan):
        state, level, _ = status_fields(op.data)
        return (f"channel {chan} STATUS 0x{op.data:016x} read at cycle {op.accept_cycle} "
                f"(STATE {state} {STATE_NAMES.get(state, 'undefined')}, FIFO_LEVEL {level})")

    def _check_word(self, op, chan):
        """The channel page's field rules: FIFO_LEVEL counts every command the
        channel holds (the active one stays at the FIFO head until it
        retires), so a non-zero level with nothing active, aborting or
        halted is WAITING, and a zero level is IDLE or HALTED."""
        state, level, full = status_fields(op.data)
        depth = self.env.fifo_depth
        problems = []
        if state not in STATE_NAMES:
            problems.append("STATE is none of the five states")
        if level > depth:
            problems.append(f"FIFO_LEVEL above FIFO_DEPTH {depth}")
        if full != (level == depth):
            problems.append(f"FIFO_FULL {full} at FIFO_DEPTH {depth}")
        if level and state == ivm.CH_IDLE:
            problems.append("idle with commands queued: a queued command is waiting")
        if not level and state in (ivm.CH_WAITING, ivm.CH_ACTIVE, ivm.CH_ABORTING):
            problems.append("no command queued or running, so idle or halted")
        for problem in problems:
            self.env.fail(f"{self._where(op, chan)}: {problem}")
        self.checked += 1

    def _check_model(self, op, chan):
        """Against the model in the SETTLE cycles either side of the read:
        where the model's view holds still, STATUS must say the same."""
        first = op.accept_cycle
        around = [self.view[cycle][chan] for cycle in range(first - SETTLE, first + SETTLE + 1)
                  if cycle in self.view]
        state, level, _ = status_fields(op.data)
        levels = [lvl for lvl, _, _ in around]
        expect = None
        if all(halted for _, halted, _ in around):
            expect = (ivm.CH_HALTED,)
        elif all(lvl == 0 and not halted for lvl, halted, _ in around):
            expect = (ivm.CH_IDLE,)
        elif all(lvl and not halted and not started for lvl, halted, started in around):
            expect = (ivm.CH_WAITING,)
        elif all(lvl and not halted and started for lvl, halted, started in around):
            expect = (ivm.CH_ACTIVE, ivm.CH_ABORTING)
        problems = []
        if not min(levels) <= level <= max(levels):
            problems.append(f"model FIFO level {min(levels)} to {max(levels)} around the read")
        if expect is not None and state not in expect:
            problems.append(f"model: {' or '.join(STATE_NAMES[s] for s in expect)}")
        if state == ivm.CH_HALTED and not any(halted for _, halted, _ in around):
            problems.append("model: not halted")
        for problem in problems:
            self.env.fail(f"{self._where(op, chan)}: {problem}")

    def _check_coverage(self):
        """Each retirement with a command queued behind it, and each RESUME of
        the poller, was polled in every cycle of its SETTLE cycles, give or
        take the other polled channels' turns and one request between them."""
        self.crossings += [(op.accept_cycle, chan) for op, chan in self.resumes]
        if not self.crossings:
            return
        span = len({chan for _, chan in self.polls}) + 2
        accepted = {}
        for op, chan in self.polls:
            if op.accept_cycle is not None:
                accepted.setdefault(chan, set()).add(op.accept_cycle)
        missed = []
        for cycle, chan in self.crossings:
            seen = accepted.get(chan, set())
            for later in range(cycle + 1, cycle + SETTLE + 1):
                if not any(later - back in seen for back in range(span)):
                    missed.append(f"channel {chan} at cycle {later} (retirement or RESUME "
                                  f"at {cycle})")
                    break
        if missed:
            raise AssertionError("test inconclusive: STATUS not polled across "
                                 + "; ".join(missed[:4]))
        self.env.stats["retirements and RESUMEs with commands queued, polled across"] += len(
            self.crossings)


class Commands:
    """The commands of the test: per channel a long ADD, short ADDs, zero
    counts and one outside its write window (rejected, the channel halts)."""

    def __init__(self, env):
        self.env = env
        self.tag = 0
        self.shorts = 0

    def region(self, chan):
        base = SOURCES + REGION * chan
        return base, base + REGION - 1

    def _next_tag(self):
        self.tag = (self.tag + 1) & 0xFF
        return self.tag

    def make(self, chan, kind):
        base = self.region(chan)[0]
        if kind == "L":
            return command(ivm.OP_ADD, vd=base, vs1=0, vs2=32, count=LONG, tag=self._next_tag())
        if kind == "Z":
            return command(ivm.OP_ADD, vd=base, vs1=0, vs2=32, count=0, tag=self._next_tag())
        if kind == "R":         # vd below the write window
            return command(ivm.OP_SUB, vd=0, vs1=2, vs2=34, count=SHORT, tag=self._next_tag())
        self.shorts += 1
        slot = self.shorts % 8
        return command(ivm.OP_ADD, vd=base + 24 + 2 * slot, vs1=2 * (self.shorts % 16),
                       vs2=32 + 2 * (self.shorts % 16), count=SHORT, tag=self._next_tag())

    def push(self, chan, kinds):
        """Submit the pushes of `kinds`, one letter a command (L long, A short,
        Z zero count, R rejected); returns the last CMD_HI write."""
        last = None
        for kind in kinds:
            last = self.env.push_ops(chan, self.make(chan, kind))
        return last

    async def halt(self, chans):
        """Push the rejected command on each channel; wait until the channels
        are halted with their FIFOs empty and settled."""
        for chan in chans:
            self.push(chan, "R")
        env = self.env
        await env.wait_until(lambda: all(env.model.chan[c].halted for c in chans), 2_000, "halts")
        await env.cycles(SETTLE + 2)


async def run_phase(env, poller, chans, work, what):
    """Poll `chans` while `work()` runs and every command it counts retires."""
    before = {chan: env.model.chan[chan].retired for chan in range(env.channels)}
    poller.begin(chans)
    expected = await work()
    await env.wait_until(lambda: all(env.model.chan[c].retired >= before[c] + n
                                     for c, n in expected.items()), 20_000, what)
    await env.wait_until(lambda: all(env.model.chan[c].quiescent() for c in chans), 20_000,
                         f"{what}: channels quiescent")
    await env.cycles(2 * SETTLE)
    await poller.end()
    env.dut._log.info(f"{what}: {len(poller.polls)} STATUS reads, {len(poller.crossings)} "
                      f"retirements and RESUMEs with commands queued behind")
    await env.check_everything()


@cocotb.test()
async def test_status_state_vs_fifo_level(dut):
    """STATUS read every cycle on one channel, then round-robin on up to four
    at once, across: a command retiring with others queued, zero-count
    commands with commands behind them, a rejected command's halt and RESUME
    (at once and later), a FLUSH; every read checked field by field and
    against the model, then every register and pool word."""
    env = await new_env(dut)
    depth, nreg = env.fifo_depth, env.nreg
    poller = StatusPoller(env)
    cmds = Commands(env)
    group = list(range(min(env.channels, 4)))
    assert SOURCES + REGION * env.channels <= nreg, "channel regions do not fit the pool"

    async def two_short():
        # Two short ADDs, the second queued behind the first, windows at reset.
        env.push_ops(0, command(ivm.OP_ADD, vd=10, vs1=20, vs2=30, count=16, tag=1))
        env.push_ops(0, command(ivm.OP_ADD, vd=40, vs1=20, vs2=30, count=16, tag=2))
        return {0: 2}

    async def behind_running(chans, follow):
        """A long ADD on each channel, commands pushed behind it while it runs."""
        for chan in chans:
            cmds.push(chan, "L" + follow[:depth - 1])
        return {chan: depth for chan in chans}

    async def halted_then_resume(chans):
        """Halted channels with full FIFOs, resumed together."""
        await cmds.halt(chans)
        for chan in chans:
            last = cmds.push(chan, FULL[depth])
        await env.complete(last)
        await env.cycles(SETTLE + 2)
        for chan in chans:
            env.submit(True, ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_RESUME)
        return {chan: 1 + depth for chan in chans}

    async def resume_at_halt(chan):
        """A rejected command with commands queued behind it, resumed in the
        cycle after a STATUS read first shows the halt."""
        poller.resume_on_halt.add(chan)
        cmds.push(chan, "R" + "A" * (depth - 1))
        return {chan: depth}

    async def flushed(chan):
        await cmds.halt([chan])
        await env.complete(cmds.push(chan, "A" * depth))
        env.submit(True, ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_FLUSH)
        return {chan: 1}

    async def together():
        expected = await behind_running(group[:-1], FOLLOW)
        expected.update(await resume_at_halt(group[-1]))
        return expected

    async def body():
        nprng = np.random.default_rng(81)
        await env.load_pool(dict(enumerate(random_words(nprng, SOURCES))))
        await run_phase(env, poller, [0], two_short, "two short ADDs, windows at reset")
        for chan in range(env.channels):
            await env.set_windows(chan, (0, nreg - 1), cmds.region(chan))
        await run_phase(env, poller, [0], lambda: behind_running([0], "A" * 8),
                        "short ADDs behind a running one")
        await run_phase(env, poller, [0], lambda: behind_running([0], FOLLOW),
                        "zero counts behind a running ADD")
        await run_phase(env, poller, [0], lambda: resume_at_halt(0),
                        "RESUME at the halt, commands queued behind the rejected one")
        await run_phase(env, poller, [0], lambda: halted_then_resume([0]),
                        "RESUME of a halted channel with a full FIFO")
        await run_phase(env, poller, [0], lambda: flushed(0), "FLUSH of a halted channel")
        await run_phase(env, poller, group, lambda: halted_then_resume(group),
                        f"channels {group} halted with full FIFOs, resumed together")
        await run_phase(env, poller, group, together,
                        f"channels {group}: running, queued, rejected and resumed at once")
        for chan in range(env.channels):
            await env.set_windows(chan, (0, nreg - 1), (0, nreg - 1))
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 100_000)
    assert poller.checked, "no STATUS read was checked"
    env.stats["STATUS reads checked field by field"] = poller.checked
    env.finish()
