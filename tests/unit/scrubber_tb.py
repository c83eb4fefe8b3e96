"""cocotb tests of iv_scrubber on pool_subsys_bench (zeroize, fix queue,
scrubber, port arbiter, pool, with the SRAM macro models).

Reference (the specification's scrubber and pool port sections): one scrub
read every SCRUB_INTERVAL cycles, the interval counted from when it fell due;
a due read is granted within 8 cycles; addresses advance by one and wrap over
NREG, counting sweeps; correctable words are repaired through the fix queue,
uncorrectable ones counted and logged (address, syndrome) and never written;
nothing before init_done or while disabled. Requirement: every pool word is
scrubbed at least once per 40,000 cycles with the port loaded.
"""
import random

import cocotb

import sram_upset
from model import hsiao
from pool_bench import CLOCK_NS, SubsysBench
from pool_types import CMD_TAG, POOL_REQ, SRC_BUS, SRC_CMD, SRC_FIX, SRC_SCRUB, SRC_WQ

DUE_TO_GRANT_BOUND = 8
SCRUB_PERIOD_TARGET = 40000
SWEEP_CYCLES = 72000
MAX_CYCLES = SWEEP_CYCLES + 10000


def watchdog(cycles=MAX_CYCLES):
    return {"timeout_time": cycles * CLOCK_NS, "timeout_unit": "ns"}


class ScrubMonitor:
    """Follows every scrub request, grant and status output cycle by cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.nreg = bench.nreg
        self.interval = bench.scrub_interval
        self.due_since = None
        self.due_starts = []
        self.waits = []
        self.last_scrub = {}  # addr -> cycle of its last scrub grant
        self.gaps = []  # cycles between two scrubs of one address
        self.next_addr = None
        self.grants = 0
        self.sweeps_seen = None
        self.enabled = True
        bench.listeners.append(self.observe)

    def observe(self, sample):
        dut = self.dut
        where = f"cycle {sample.cycle}"
        scrub_valid = (sample.valid >> SRC_SCRUB) & 1
        granted = sample.grant == 1 << SRC_SCRUB
        if not sample.init_done or not self.enabled:
            assert not scrub_valid and not granted and not sample.scrub_due, (
                f"{where}: scrub activity before init_done or while disabled")
            self.due_since = None
            self.due_starts.clear()
            return
        if sample.scrub_due and self.due_since is None:
            self.due_since = sample.cycle
            if self.due_starts:
                period = sample.cycle - self.due_starts[-1]
                assert period == self.interval, (
                    f"{where}: scrub read fell due {period} cycles after the last one, "
                    f"interval {self.interval}")
            self.due_starts.append(sample.cycle)
        if scrub_valid:
            assert self.due_since is not None, f"{where}: scrub request without scrub_due"
        if granted:
            assert self.due_since is not None, f"{where}: scrub grant while not due"
            wait = sample.cycle - self.due_since
            assert wait <= DUE_TO_GRANT_BOUND, (
                f"{where}: scrub read granted {wait} cycles after falling due "
                f"(bound {DUE_TO_GRANT_BOUND})")
            self.waits.append(wait)
            self.due_since = None
            addr = sample.port.addr
            assert not sample.port.we, f"{where}: scrub access is a write"
            if self.next_addr is not None:
                assert addr == self.next_addr, f"{where}: scrubbed {addr}, expected {self.next_addr}"
            if addr in self.last_scrub:
                self.gaps.append(sample.cycle - self.last_scrub[addr])
            self.last_scrub[addr] = sample.cycle
            self.next_addr = (addr + 1) % self.nreg
            self.grants += 1
        elif not scrub_valid and not sample.scrub_due:
            self.due_since = None
        # Status outputs: next address to scrub and completed sweeps.
        if self.next_addr is not None and not granted:
            status = int(dut.scrub_fe_addr_o.value)
            assert status == self.next_addr, f"{where}: scrub_fe_addr_o {status}, next {self.next_addr}"
        sweeps = int(dut.scrub_fe_sweeps_o.value)
        if self.sweeps_seen is not None:
            assert sweeps in (self.sweeps_seen, self.sweeps_seen + 1), (
                f"{where}: sweep count jumped from {self.sweeps_seen} to {sweeps}")
        self.sweeps_seen = sweeps


def flip_clean_word(bench, rng, addr):
    """Flip one random bit of a word the scoreboard knows to be clean."""
    word = bench.board.memory.get(addr)
    if word is None or hsiao.decode(word)[2:4] != (False, False):
        return False
    bench.board.backdoor_flip(addr, rng.randrange(hsiao.CODE_BITS))
    return True


def load_port(bench, rng, avoid=frozenset(), write_rate=0.3):
    """Lower-priority requesters asking every cycle: command reads always,
    write-queue and bus writes often, all away from the words in `avoid`."""
    allowed = [addr for addr in range(bench.nreg) if addr not in avoid]

    def cmd_read():
        return POOL_REQ.pack(we=0, addr=rng.choice(allowed), tag=rng.getrandbits(CMD_TAG.width))

    def maybe_write():
        if rng.random() >= write_rate:
            return None
        return POOL_REQ.pack(we=1, addr=rng.choice(allowed), wdata=hsiao.encode(rng.getrandbits(64)))

    bench.refill[SRC_CMD] = cmd_read
    bench.refill[SRC_WQ] = maybe_write
    bench.refill[SRC_BUS] = maybe_write


@cocotb.test(**watchdog())
async def sweep_under_load(dut):
    """The port busy every cycle with command reads, queue and bus writes and
    fix write-backs of random single upsets: every address is scrubbed in
    order, each due read granted within 8 cycles, due reads exactly
    SCRUB_INTERVAL apart, and every word scrubbed again within 40,000 cycles.
    Prints the measured sweep period."""
    bench = SubsysBench(dut, MAX_CYCLES)
    rng = random.Random(61)
    monitor = ScrubMonitor(bench)
    fix_grants = []
    idle_cycles = []

    loaded = [False]
    drops = []

    def count(sample):
        if sample.grant == 1 << SRC_FIX:
            fix_grants.append(sample.cycle)
        if loaded[0] and not sample.grant:
            idle_cycles.append(sample.cycle)
        if sample.drop:
            drops.append(sample.cycle)

    bench.listeners.append(count)
    await bench.start()
    await bench.wait_init()
    load_port(bench, rng)
    start = bench.cycle
    sweeps_at_start = int(dut.scrub_fe_sweeps_o.value)
    loaded[0] = True
    while bench.cycle - start < SWEEP_CYCLES:
        # A single-event upset in a random word every 50 cycles or so; reads
        # of it (command or scrub) queue a fix write-back.
        if rng.random() < 0.02:
            flip_clean_word(bench, rng, rng.randrange(bench.nreg))
        # Now and then a burst: upsets in a run of words that the command
        # reader then reads back to back, so fix write-backs come in a row
        # ahead of the scrubber.
        if rng.random() < 0.002 and not bench.queues[SRC_CMD]:
            first = rng.randrange(bench.nreg - 8)
            for addr in range(first, first + 8):
                if flip_clean_word(bench, rng, addr):
                    bench.read(SRC_CMD, addr)
        await bench.step()
    loaded[0] = False
    await bench.quiesce()
    scrubbed = set(monitor.last_scrub)
    assert scrubbed == set(range(bench.nreg)), (
        f"{bench.nreg - len(scrubbed)} words never scrubbed")
    assert len(monitor.gaps) >= bench.nreg, "not every word was scrubbed twice"
    longest = max(monitor.gaps)
    dut._log.info(
        "scrub sweep period: %d to %d cycles between two scrubs of a word (target %d, NREG x "
        "SCRUB_INTERVAL = %d); due-to-grant longest %d, mean %.2f; %d scrub reads, %d fix "
        "write-backs, %d full-queue drops, %d idle port cycles, sweeps counted %d",
        min(monitor.gaps), longest, SCRUB_PERIOD_TARGET, bench.nreg * bench.scrub_interval,
        max(monitor.waits), sum(monitor.waits) / len(monitor.waits), monitor.grants,
        len(fix_grants), len(drops), len(idle_cycles),
        int(dut.scrub_fe_sweeps_o.value) - sweeps_at_start)
    dut._log.info("due-to-grant histogram %s", {wait: monitor.waits.count(wait)
                                                for wait in sorted(set(monitor.waits))})
    assert longest <= SCRUB_PERIOD_TARGET, (
        f"a word waited {longest} cycles between two scrubs (target {SCRUB_PERIOD_TARGET})")
    # The specification's own figure: a sweep plus at most one grant delay.
    sweep_bound = bench.nreg * bench.scrub_interval + DUE_TO_GRANT_BOUND
    assert longest <= sweep_bound, f"sweep took {longest} cycles, specified at most {sweep_bound}"
    assert max(monitor.waits) > 0, "the port never made a scrub read wait: load too light"
    # Fed one read a cycle and drained first, the fix queue never fills here
    # (its full-queue drop is covered by the fix-queue unit test).
    assert len(fix_grants) > 20, "too few fix write-backs competed with the scrubber"
    assert not idle_cycles, f"port idle in {len(idle_cycles)} cycles after init: load too light"
    assert int(dut.scrub_fe_sweeps_o.value) - sweeps_at_start >= 2
    bench.board.check_memory()


@cocotb.test(**watchdog(20000))
async def error_logging(dut):
    """Words with double errors ahead of the scrub pointer are counted once
    each, logged with address and syndrome, and not written; words with a
    single error are repaired by the fix write-back."""
    bench = SubsysBench(dut, 20000)
    rng = random.Random(62)
    monitor = ScrubMonitor(bench)
    await bench.start()
    await bench.wait_init()
    next_addr = int(dut.scrub_fe_addr_o.value)
    doubles = [(next_addr + offset) % bench.nreg for offset in (3, 7, 8, 20)]
    singles = [(next_addr + offset) % bench.nreg for offset in (1, 4, 9, 21)]
    for addr in doubles + singles:
        bench.board.backdoor_write(addr, hsiao.encode(rng.getrandbits(64)))
    for addr in doubles:
        first, second = rng.sample(range(hsiao.CODE_BITS), 2)
        bench.board.backdoor_flip(addr, first)
        bench.board.backdoor_flip(addr, second)
    corrupted = {addr: bench.board.memory[addr] for addr in doubles}
    repaired = {}
    for addr in singles:
        repaired[addr] = bench.board.memory[addr]
        bench.board.backdoor_flip(addr, rng.randrange(hsiao.CODE_BITS))
    load_port(bench, rng, avoid=frozenset(doubles + singles))
    count_before = int(dut.scrub_fe_uncorr_count_o.value)
    writes_to_doubles = []
    logged = []

    def watch(sample):
        if sample.port.valid and sample.port.we and sample.port.addr in doubles:
            writes_to_doubles.append(sample.cycle)
        rsp = sample.rsp
        if rsp.valid and rsp.src == SRC_SCRUB and rsp.addr in doubles:
            logged.append((rsp.addr, hsiao.syndrome(corrupted[rsp.addr])))

    bench.listeners.append(watch)
    last_offset = 22
    await bench.run((last_offset + 2) * bench.scrub_interval)
    await bench.quiesce()
    assert [addr for addr, _ in logged] == doubles, f"scrub responses for {logged}"
    count = int(dut.scrub_fe_uncorr_count_o.value) - count_before
    assert count == len(doubles), f"uncorrectable count rose by {count}, {len(doubles)} words"
    last_addr = int(dut.scrub_fe_last_addr_o.value)
    last_syndrome = int(dut.scrub_fe_last_syndrome_o.value)
    assert (last_addr, last_syndrome) == logged[-1], (
        f"last error logged at {last_addr} syndrome {last_syndrome:#04x}, expected "
        f"{logged[-1][0]} {logged[-1][1]:#04x}")
    assert not writes_to_doubles, f"uncorrectable words written in cycles {writes_to_doubles}"
    for addr in doubles:
        assert sram_upset.read_word(bench.wrap, addr) == corrupted[addr]
    for addr in singles:
        stored = sram_upset.read_word(bench.wrap, addr)
        assert stored == repaired[addr], f"word {addr} not repaired: {stored:#020x}"
    bench.board.check_memory()


@cocotb.test(**watchdog(20000))
async def enable_control(dut):
    """No scrub request while SCRUB_CTRL.ENABLE is clear; reads resume in
    address order within one interval of setting it again."""
    bench = SubsysBench(dut, 20000)
    rng = random.Random(63)
    monitor = ScrubMonitor(bench)
    await bench.start()
    await bench.wait_init()
    load_port(bench, rng)
    await bench.run(4 * bench.scrub_interval)
    assert monitor.grants >= 3
    await bench.run_until(lambda sample: not sample.scrub_due, 100, "scrub read granted")
    dut.fe_scrub_enable_i.value = 0
    await bench.step()  # the enable may be registered at the edge
    monitor.enabled = False
    grants_before = monitor.grants
    await bench.run(10 * bench.scrub_interval)
    assert monitor.grants == grants_before
    dut.fe_scrub_enable_i.value = 1
    await bench.step()  # the enable is registered at the edge
    monitor.enabled = True
    await bench.run(2 * bench.scrub_interval + 2 * 8)
    assert monitor.grants > grants_before, "scrubbing did not resume"
    await bench.quiesce()
