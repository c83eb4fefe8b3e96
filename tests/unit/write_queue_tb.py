"""cocotb tests of iv_write_queue. The bench plays the lane datapath and the
gather/scatter unit (pushes only with a free sequencer credit, as the
sequencer guarantees; the unit's entry waits while the datapath pushes) and
the port arbiter (random grants), and checks every port request, credit,
retire, write and flag event against the accepted entries in order."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_NS = 10
MAX_CYCLES = 60000
WQ_DEPTH = 8  # iv_pkg WqDepth: the sequencer's credits

# wq_entry_t and pool_req_t, MSB first in declaration order (iv_pkg).
ENTRY_FIELDS = [("write", 1), ("last", 1), ("aborted", 1), ("flags", 2), ("wr_inc", 13),
                ("chan", 3), ("addr", 13), ("codeword", 72)]
REQ_FIELDS = [("we", 1), ("addr", 13), ("wdata", 72), ("tag", 21)]


def width_of(layout):
    return sum(bits for _, bits in layout)


def pack(fields, layout):
    value = 0
    for name, width in layout:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


def unpack(value, layout):
    fields = {}
    position = sum(width for _, width in layout)
    for name, width in layout:
        position -= width
        fields[name] = (value >> position) & ((1 << width) - 1)
    return fields


async def watchdog(dut):
    for _ in range(MAX_CYCLES):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: test still running after {MAX_CYCLES} cycles")


class QueueBench:
    """Drives pushes and grants at falling edges, samples every output there
    (the state after the previous rising edge), and keeps per-entry times."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.entries = []        # every pushed entry, in order
        self.push_cycle = []     # cycle of each push
        self.grants = []         # cycle of each grant, in order
        self.credits = []        # cycle of each credit pulse
        self.retires = []        # (cycle, chan, aborted)
        self.writes = []         # (cycle, chan, write_inc)
        self.flag_events = []    # (cycle, chan, flags)
        self.pending_req = None  # request seen but not granted, for stability
        self.last_valid = 0      # wq_arb_valid_o sampled in the last step
        self.gs_entry = None     # the second input's entry, offered until accepted
        self.gs_offered = 0      # cycles the current second-input entry has waited
        self.gs_waits = []       # cycles each second-input entry waited
        self.sources = []        # "dp" or "gs" of every accepted entry

    async def start(self):
        dut = self.dut
        # Reset is asserted before the first evaluation, so no edge of the
        # random initial state is ever seen out of reset.
        dut.rst_ni.value = Immediate(0)
        dut.dp_wq_valid_i.value = 0
        dut.dp_wq_entry_i.value = 0
        dut.gs_wq_valid_i.value = 0
        dut.gs_wq_entry_i.value = 0
        dut.arb_wq_grant_i.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(watchdog(dut))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def outstanding(self):
        """Credits in use: entries pushed whose credit has not come back, and
        the second input's entry still waiting (it holds its credit)."""
        return len(self.entries) - len(self.credits) + int(self.gs_entry is not None)

    def random_entry(self):
        rng = self.rng
        write = rng.random() < 0.7
        return {"write": int(write), "last": int(rng.random() < 0.3),
                "aborted": int(rng.random() < 0.15),
                "flags": rng.choice([0, 0, 1, 2, 3]), "wr_inc": rng.choice([0, 1, rng.getrandbits(13)]),
                "chan": rng.randrange(8), "addr": rng.getrandbits(13),
                "codeword": rng.getrandbits(72)}

    async def step(self, push_rate, grant_rate, entry_maker=None, gs_rate=0.0, gs_maker=None):
        """One cycle, from a falling edge to the next: sample the request, drive
        this cycle's pushes and grant (they act at the rising edge), then sample
        the cycle's events. The datapath pushes at `push_rate`; the second input
        offers a new entry at `gs_rate` and holds it until ready."""
        dut = self.dut
        await ReadOnly()
        valid = int(dut.wq_arb_valid_o.value)
        self.last_valid = valid
        request = unpack(int(dut.wq_arb_req_o.value), REQ_FIELDS) if valid else None
        if self.pending_req is not None:
            assert request is not None, f"cycle {self.cycle}: request withdrawn before its grant"
            assert request == self.pending_req, (
                f"cycle {self.cycle}: request changed while waiting: {self.pending_req} -> {request}")
        if request is not None:
            index = len(self.grants)
            writes = [e for e in self.entries if e["write"]]
            assert index < len(writes), f"cycle {self.cycle}: port request with no write entry queued"
            want = writes[index]
            assert request["we"] == 1, f"cycle {self.cycle}: request is not a write"
            assert (request["addr"], request["wdata"]) == (want["addr"], want["codeword"]), (
                f"cycle {self.cycle}: request addr {request['addr']} data {request['wdata']:#x}, "
                f"expected write entry {index}: addr {want['addr']} data {want['codeword']:#x}")
        await Timer(1, unit="ns")
        grant = request is not None and self.rng.random() < grant_rate
        dut.arb_wq_grant_i.value = int(grant)
        if grant:
            self.grants.append(self.cycle)
            self.pending_req = None
        else:
            self.pending_req = request
        push = self.outstanding() < WQ_DEPTH and self.rng.random() < push_rate
        dut.dp_wq_valid_i.value = int(push)
        dp_entry = None
        if push:
            dp_entry = (entry_maker or self.random_entry)()
            dut.dp_wq_entry_i.value = pack(dp_entry, ENTRY_FIELDS)
        if (self.gs_entry is None and self.outstanding() + int(push) < WQ_DEPTH
                and self.rng.random() < gs_rate):
            self.gs_entry = (gs_maker or self.random_entry)()
            self.gs_offered = 0
        dut.gs_wq_valid_i.value = int(self.gs_entry is not None)
        if self.gs_entry is not None:
            dut.gs_wq_entry_i.value = pack(self.gs_entry, ENTRY_FIELDS)
        else:
            dut.gs_wq_entry_i.value = self.rng.getrandbits(width_of(ENTRY_FIELDS))
        # Events of this cycle, after the grant: they may follow it at once.
        await Timer(1, unit="ns")
        await ReadOnly()
        ready = int(dut.wq_gs_ready_o.value)
        assert ready == int(not push), (
            f"cycle {self.cycle}: second input ready {ready} with the datapath pushing {int(push)}")
        if push:
            self.entries.append(dp_entry)
            self.push_cycle.append(self.cycle)
            self.sources.append("dp")
        if self.gs_entry is not None:
            if ready:
                self.entries.append(self.gs_entry)
                self.push_cycle.append(self.cycle)
                self.sources.append("gs")
                self.gs_waits.append(self.gs_offered)
                self.gs_entry = None
            else:
                self.gs_offered += 1
        if int(dut.wq_seq_credit_o.value):
            self.credits.append(self.cycle)
        if int(dut.wq_sched_retire_valid_o.value):
            self.retires.append((self.cycle, int(dut.wq_sched_retire_chan_o.value),
                                 int(dut.wq_sched_retire_aborted_o.value)))
        if int(dut.wq_sched_write_valid_o.value):
            self.writes.append((self.cycle, int(dut.wq_sched_write_chan_o.value),
                                int(dut.wq_sched_write_inc_o.value)))
        if int(dut.wq_sched_flag_valid_o.value):
            self.flag_events.append((self.cycle, int(dut.wq_sched_flag_chan_o.value),
                                     int(dut.wq_sched_flags_o.value)))
        self.cycle += 1
        await FallingEdge(dut.clk_i)

    async def drain(self, limit=400):
        for _ in range(limit):
            if self.gs_entry is None and len(self.credits) == len(self.entries) and len(
                    self.retires) == sum(e["last"] for e in self.entries):
                break
            await self.step(push_rate=0.0, grant_rate=1.0)
        for _ in range(4):
            await self.step(push_rate=0.0, grant_rate=1.0)
        self.verify()

    def verify(self):
        """Reconcile the event streams with the pushed entries."""
        entries = self.entries
        assert len(self.credits) == len(entries), (
            f"{len(self.credits)} credits for {len(entries)} entries")
        write_index = [i for i, e in enumerate(entries) if e["write"]]
        assert len(self.grants) == len(write_index), (
            f"{len(self.grants)} grants for {len(write_index)} write entries")
        # Entries leave in order, one credit each: the k-th credit is entry k.
        previous = -1
        for index, credit_cycle in enumerate(self.credits):
            assert credit_cycle > self.push_cycle[index], (
                f"entry {index}: credit in cycle {credit_cycle}, pushed in {self.push_cycle[index]}")
            assert credit_cycle > previous, "two credits in one cycle"
            previous = credit_cycle
        for grant_number, index in enumerate(write_index):
            grant_cycle = self.grants[grant_number]
            credit_cycle = self.credits[index]
            assert grant_cycle <= credit_cycle <= grant_cycle + 1, (
                f"write entry {index} granted in cycle {grant_cycle}, credit in {credit_cycle}")
        # Write events: one per granted write, in order, right after the grant.
        assert len(self.writes) == len(write_index), (
            f"{len(self.writes)} write events for {len(write_index)} writes")
        for grant_number, index in enumerate(write_index):
            event_cycle, chan, inc = self.writes[grant_number]
            assert chan == entries[index]["chan"], (
                f"write event {grant_number}: channel {chan}, entry has {entries[index]['chan']}")
            assert inc == entries[index]["wr_inc"], (
                f"write event {grant_number}: increment {inc}, entry has {entries[index]['wr_inc']}")
            assert self.grants[grant_number] <= event_cycle <= self.grants[grant_number] + 1, (
                f"write event of entry {index} in cycle {event_cycle}, grant in "
                f"{self.grants[grant_number]}")
        # Retire events: one per last entry, in order, when that entry leaves.
        last_index = [i for i, e in enumerate(entries) if e["last"]]
        assert len(self.retires) == len(last_index), (
            f"{len(self.retires)} retire events for {len(last_index)} last entries")
        for number, index in enumerate(last_index):
            event_cycle, chan, aborted = self.retires[number]
            want = (entries[index]["chan"], entries[index]["aborted"])
            assert (chan, aborted) == want, (
                f"retire {number}: channel {chan} aborted {aborted}, expected {want}")
            assert abs(event_cycle - self.credits[index]) <= 1, (
                f"retire of entry {index} in cycle {event_cycle}, it left in {self.credits[index]}")
        # Flag events: one per entry with flags, written or not, as it leaves.
        flag_index = [i for i, e in enumerate(entries) if e.get("flags", 0)]
        assert len(self.flag_events) == len(flag_index), (
            f"{len(self.flag_events)} flag events for {len(flag_index)} entries with flags")
        for number, index in enumerate(flag_index):
            event_cycle, chan, flags = self.flag_events[number]
            want = (entries[index]["chan"], entries[index]["flags"])
            assert (chan, flags) == want, (
                f"flag event {number}: channel {chan} flags {flags}, expected {want}")
            assert abs(event_cycle - self.credits[index]) <= 1, (
                f"flag event of entry {index} in cycle {event_cycle}, it left in "
                f"{self.credits[index]}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def random_traffic(dut):
    """Random entries under random push and grant rates, then a full drain."""
    bench = QueueBench(dut, random.Random(1))
    await bench.start()
    for push_rate, grant_rate in [(0.9, 0.9), (0.9, 0.3), (0.5, 1.0), (1.0, 0.1),
                                  (0.3, 0.5), (1.0, 1.0), (0.7, 0.05), (1.0, 0.6)]:
        for _ in range(2000):
            await bench.step(push_rate, grant_rate)
    await bench.drain()
    assert len(bench.entries) > 5000


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def no_write_entries_skip_the_port(dut):
    """Entries without a write never ask for the port, even with no grants,
    and still return their credit and retire; a run of them flows freely."""
    bench = QueueBench(dut, random.Random(2))
    await bench.start()

    def no_write():
        entry = bench.random_entry()
        entry["write"] = 0
        return entry

    for _ in range(400):
        await bench.step(push_rate=0.9, grant_rate=0.0, entry_maker=no_write)
    assert not bench.grants
    await bench.drain()
    # Every no-write entry left without a grant within a few cycles.
    for index, credit_cycle in enumerate(bench.credits):
        assert credit_cycle - bench.push_cycle[index] <= 2 + bench.outstanding(), (
            f"no-write entry {index} held {credit_cycle - bench.push_cycle[index]} cycles")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def full_queue_holds_everything(dut):
    """With the port refused, the queue holds all eight write entries with a
    steady request; a no-write entry behind a stalled write waits its turn."""
    rng = random.Random(3)
    bench = QueueBench(dut, rng)
    await bench.start()
    for round_index in range(30):
        first = len(bench.entries)
        for _ in range(WQ_DEPTH + 6):
            await bench.step(push_rate=1.0, grant_rate=0.0)
        # All credits are out, nothing may have left unless it had no write
        # and only no-write entries stood before it.
        stalled = next((i for i in range(first, len(bench.entries)) if bench.entries[i]["write"]),
                       None)
        if stalled is not None:
            assert len(bench.credits) <= stalled, (
                f"round {round_index}: {len(bench.credits)} entries left past a stalled write "
                f"(entry {stalled})")
            await bench.step(push_rate=0.0, grant_rate=0.0)
            assert bench.last_valid == 1, "stalled write does not ask for the port"
        for _ in range(rng.randrange(20, 60)):
            await bench.step(push_rate=0.8, grant_rate=rng.choice([0.2, 0.5, 1.0]))
    await bench.drain()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def request_waits_immediately(dut):
    """A write entry pushed into an empty queue asks for the port in the next
    cycle (the request comes from flops)."""
    bench = QueueBench(dut, random.Random(4))
    await bench.start()
    for _ in range(200):
        entry = bench.random_entry()
        entry["write"] = 1
        await bench.step(push_rate=1.0, grant_rate=0.0, entry_maker=lambda: entry)
        await bench.step(push_rate=0.0, grant_rate=0.0)
        assert bench.last_valid == 1, "no port request the cycle after a push"
        for _ in range(bench.rng.randrange(0, 3)):
            await bench.step(push_rate=0.0, grant_rate=0.0)
        while len(bench.grants) < sum(e["write"] for e in bench.entries):
            await bench.step(push_rate=0.0, grant_rate=1.0)
    await bench.drain()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def two_inputs_in_order(dut):
    """Both inputs under random rates and grants: entries leave in the order
    they were accepted, whichever input they came from, with their write
    increments and flags."""
    bench = QueueBench(dut, random.Random(5))
    await bench.start()
    for push_rate, gs_rate, grant_rate in [(0.5, 0.5, 0.9), (0.9, 0.9, 0.3), (0.2, 1.0, 1.0),
                                           (1.0, 1.0, 0.6), (0.0, 1.0, 0.5), (0.6, 0.3, 0.05),
                                           (0.4, 0.8, 1.0)]:
        for _ in range(2000):
            await bench.step(push_rate, grant_rate, gs_rate=gs_rate)
    await bench.drain()
    assert bench.sources.count("gs") > 2000 and bench.sources.count("dp") > 2000, (
        f"{bench.sources.count('gs')} second-input and {bench.sources.count('dp')} datapath entries")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def second_input_waits_for_datapath(dut):
    """The second input's entry waits exactly while the datapath pushes and is
    taken in the first cycle the datapath does not; it keeps its place behind
    the datapath entries pushed meanwhile."""
    bench = QueueBench(dut, random.Random(6))
    await bench.start()
    for round_index in range(150):
        burst = bench.rng.randint(0, 5)
        # Room for the burst and the waiting entry.
        while bench.outstanding():
            await bench.step(push_rate=0.0, grant_rate=1.0)
        first = len(bench.entries)
        for cycle in range(burst + 1):
            await bench.step(push_rate=1.0 if cycle < burst else 0.0, grant_rate=0.0,
                             gs_rate=1.0 if cycle == 0 else 0.0)
        assert bench.gs_entry is None, f"round {round_index}: second-input entry still waiting"
        assert bench.gs_waits[-1] == burst, (
            f"round {round_index}: second-input entry waited {bench.gs_waits[-1]} cycles behind "
            f"{burst} datapath pushes")
        assert bench.sources[first:] == ["dp"] * burst + ["gs"], (
            f"round {round_index}: accepted order {bench.sources[first:]}")
        for _ in range(bench.rng.randint(0, 20)):
            await bench.step(push_rate=0.3, grant_rate=bench.rng.choice([0.3, 1.0]), gs_rate=0.3)
    await bench.drain()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def write_increments_and_flags(dut):
    """Gather/scatter-shaped entries from the second input: written runs with
    their element counts, entries without a write that carry flags (a scatter
    whose last elements were skipped), markers; every increment reported with
    its write and every flag with its entry leaving, none for the others."""
    bench = QueueBench(dut, random.Random(7))
    await bench.start()
    rng = bench.rng

    def scatter_like():
        kind = rng.choice(["run", "run", "skipped", "marker", "gather"])
        entry = bench.random_entry()
        if kind == "run":
            entry.update(write=1, aborted=0, wr_inc=rng.randint(1, 64), flags=rng.choice([0, 2]))
        elif kind == "skipped":
            entry.update(write=0, aborted=0, wr_inc=rng.randint(1, 64), flags=2)
        elif kind == "marker":
            entry.update(write=0, last=1, aborted=1, flags=0)
        else:
            entry.update(write=1, aborted=0, wr_inc=1, flags=rng.choice([0, 1]))
        return entry

    for grant_rate in (1.0, 0.5, 0.1, 0.8):
        for _ in range(1500):
            await bench.step(push_rate=0.3, grant_rate=grant_rate, gs_rate=0.7,
                             gs_maker=scatter_like)
    await bench.drain()
    assert len(bench.flag_events) > 500, f"only {len(bench.flag_events)} flag events"
