"""cocotb tests of iv_gs_unit. The bench plays the access sequencer (slice
hand-over, preloads, the shared credit counter), the scheduler (command fields,
aborts), the port arbiter and the pool (random grants, three-cycle reads,
upsets), the write queue (second input, in-order writes) and the front end's
pool window requests, and checks results, entries, slots and progress against
the reference model and NumPy."""
import random
import sys
from collections import Counter
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from model import hsiao  # noqa: E402
from model import iv_model as model  # noqa: E402

CLOCK_NS = 10
MAX_CYCLES = 200000
WQ_DEPTH = 8  # iv_pkg WqDepth: the sequencer's credits
FWD_RUNS = WQ_DEPTH - 1  # iv_pkg GsFwdRuns
SLICE_FACTOR = 3  # iv_pkg GsSliceFactor
VLEN = 64
WORD_MASK = (1 << VLEN) - 1
READ_LATENCY = 3  # a read granted in t is visible in t + 3
IDLE_LIMIT = 24  # the specification's idle port cycles in one command
SRC_FIX, SRC_SCRUB, SRC_BUS, SRC_CMD, SRC_GS = 1, 2, 4, 5, 6
OPND_VS1, OPND_VS2, OPND_VD = 0, 1, 2
EXE_GATHER, EXE_SCATTER = 5, 6
FLAG_GATHER_OOR, FLAG_SCATTER_OOR = model.FLAG_GATHER_OOR, model.FLAG_SCATTER_OOR
# Worst case of one register (the specification's W), by (gather, ew16).
WORST = {(True, 1): 7, (True, 0): 12, (False, 1): 10, (False, 0): 19}

# Packed layouts from iv_pkg, MSB first in declaration order.
INFO_FIELDS = [("exe", 3), ("ew16", 1), ("scalar_form", 1), ("tag", 8), ("scalar", 32),
               ("vd_head", 13), ("vs1_head", 13), ("vs2_head", 13), ("nsteps", 13),
               ("last_lanes", 4)]
TAG_FIELDS = [("chan", 3), ("opnd", 2), ("dest", 13), ("first", 1), ("last", 1), ("step_end", 1)]
REQ_FIELDS = [("we", 1), ("addr", 13), ("wdata", 72), ("tag", 21)]
RSP_FIELDS = [("valid", 1), ("src", 3), ("addr", 13), ("tag", 21), ("data", 64),
              ("codeword", 72), ("corrected", 1), ("uncorrectable", 1), ("syndrome", 8),
              ("stale", 1)]
ENTRY_FIELDS = [("write", 1), ("last", 1), ("aborted", 1), ("flags", 2), ("wr_inc", 13),
                ("chan", 3), ("addr", 13), ("codeword", 72)]


def width(layout):
    return sum(bits for _, bits in layout)


def pack(fields, layout):
    value = 0
    for name, bits in layout:
        value = (value << bits) | (fields.get(name, 0) & ((1 << bits) - 1))
    return value


def unpack(value, layout):
    fields = {}
    position = width(layout)
    for name, bits in layout:
        position -= bits
        fields[name] = (value >> position) & ((1 << bits) - 1)
    return fields


def ceil_div(value, divisor):
    return -(-value // divisor)


async def watchdog(dut, limit):
    for _ in range(limit):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: test still running after {limit} cycles")


# ---------------------------------------------------------------------------
# Expected behaviour, from the specification's gather/scatter section
# ---------------------------------------------------------------------------
def slot_parts(word, pool):
    """The specification's S of a command run alone, with its parts: index
    reads, source reads after coalescing, destination reads, writes."""
    fields = model.decode(word)
    lanes, count, scalar = fields.lanes, fields.count, fields.scalar
    idx = [model.get_element(pool, fields.vs2_head, i, model.INDEX_BITS) for i in range(count)]
    parts = {"index": ceil_div(count, 4)}
    if fields.opcode == model.OP_GATHER:
        source, previous = 0, None
        for value in idx:
            if value < scalar:
                if value // lanes != previous:
                    source += 1
                previous = value // lanes
        parts.update(source=source, dest=int(count % lanes != 0), writes=ceil_div(count, lanes))
    else:
        units = scatter_units(idx, count, scalar, lanes, set())
        merges, window = 0, []
        for first, end, target, _ in units:
            if target is None:
                continue
            hit = {idx[i] % lanes for i in range(first, end) if idx[i] < scalar}
            if len(hit) < lanes and target not in window[-FWD_RUNS:]:
                merges += 1
            window.append(target)
        parts.update(source=ceil_div(count, lanes), dest=merges,
                     writes=sum(1 for unit in units if unit[2] is not None))
    parts["total"] = sum(parts.values())
    return parts


def scatter_units(idx, count, scalar, lanes, boundaries, stop=None, stop_closes=False):
    """Write units of a scatter: (first element, end element, destination
    word or None, flags). `boundaries` are the element indices where a slice
    ended with a switch (the open run written out there). With `stop`, the walk
    ends at that element and the unit open there is returned last, with end
    None; with `stop_closes` (a poisoned source word, whose indices are known)
    an open run that the stopping element ends is still closed first."""
    units = []
    first, target, flags = 0, None, 0
    for i in range(count if stop is None else stop + 1):
        if i in boundaries and i > first:
            units.append((first, i, target, flags))
            first, target, flags = i, None, 0
        if stop is not None and i == stop:
            if (stop_closes and idx[i] < scalar and target is not None
                    and idx[i] // lanes != target):
                units.append((first, i, target, flags))
                first, target, flags = i, None, 0
            break
        if idx[i] >= scalar:
            flags |= FLAG_SCATTER_OOR
            continue
        word = idx[i] // lanes
        if target is not None and word != target:
            units.append((first, i, target, flags))
            first, flags = i, 0
        target = word
    if stop is not None:
        # A unit ended by the stopping element's own word change is still open
        # when the walk reaches that element.
        units.append((first, None, target, flags))
        return units
    units.append((first, count, target, flags))
    return units


class GsCommand:
    """One gather or scatter command on one channel, and everything the bench
    observed of it."""

    def __init__(self, chan, word, name):
        fields = model.decode(word)
        self.chan, self.word, self.fields, self.name = chan, word, fields, name
        self.gather = fields.opcode == model.OP_GATHER
        self.ew, self.lanes = fields.ew, fields.lanes
        self.count, self.scalar = fields.count, fields.scalar
        self.nsteps = ceil_div(self.count, self.lanes)
        self.info = {"exe": EXE_GATHER if self.gather else EXE_SCATTER, "ew16": fields.ew16,
                     "scalar_form": 0, "tag": fields.tag, "scalar": fields.scalar,
                     "vd_head": fields.vd_head, "vs1_head": fields.vs1_head,
                     "vs2_head": fields.vs2_head, "nsteps": self.nsteps,
                     "last_lanes": self.count - (self.nsteps - 1) * self.lanes}
        self.ranges = model.ranges(word)
        self.worst = WORST[(self.gather, fields.ew16)]
        self.state = "queued"  # queued, active, retired
        self.progress = 0
        self.all_issued = False
        self.in_seq = False
        self.take_ids = []     # indices into the bench's take list
        self.entries = []
        self.slices = []
        self.boundaries = set()
        self.reads = Counter()  # (opnd, addr) -> grants
        self.grant_cycles = []
        self.abort_cycle = None
        self.abort_code = None
        self.abort_pulses = 0
        self.retired_aborted = None
        self.retire_cycle = None
        self.written = 0
        self.flags = 0
        self.pool_before = None
        self.poisoned = set()
        self.abandoned = False  # aborted by the scheduler, not by the unit
        self.start_cycle = None
        self.last_write_cycle = None
        self.idle_while_running = 0

    def index_values(self):
        return [model.get_element(self.pool_before, self.fields.vs2_head, i, model.INDEX_BITS)
                for i in range(self.count)]

    def expected_marker(self):
        """Write unit that becomes the abort marker: a destination register
        (gather) or a scatter unit number, or None."""
        fields, lanes = self.fields, self.lanes
        poison = self.poisoned
        idx = self.index_values()
        index_words = [w for w in range(ceil_div(self.count, 4)) if fields.vs2_head + w in poison]
        bad_index = min(index_words) * 4 if index_words else None
        if self.gather:
            candidates = []
            if bad_index is not None:
                candidates.append(bad_index // lanes)
            for i, value in enumerate(idx):
                if bad_index is not None and i >= bad_index:
                    break
                if value < self.scalar and fields.vs1_head + value // lanes in poison:
                    candidates.append(i // lanes)
                    break
            if self.count % lanes and fields.vd_head + self.nsteps - 1 in poison:
                candidates.append(self.nsteps - 1)
            return min(candidates) if candidates else None
        source_regs = [k for k in range(self.nsteps) if fields.vs1_head + k in poison]
        bad_source = source_regs[0] * lanes if source_regs else None
        stops = [e for e in (bad_index, bad_source) if e is not None]
        stop = min(stops) if stops else None
        # A poisoned index word hides its elements' words; a poisoned source
        # word does not, so a run its first element ends is still written.
        closes = stop is not None and stop == bad_source and stop != bad_index
        units = scatter_units(idx, self.count, self.scalar, lanes, self.boundaries, stop=stop,
                              stop_closes=closes)
        marker = len(units) - 1 if stop is not None else None
        # A merge read of a poisoned old word poisons its run, unless every lane
        # is hit (no read) or the base is forwarded from a recent unit.
        vd_poison = {a - fields.vd_head for a in poison}
        window = []
        for number, (first, end, target, _) in enumerate(units):
            if marker is not None and number >= marker:
                break
            if target is None:
                continue
            hit = {idx[i] % lanes for i in range(first, end) if idx[i] < self.scalar}
            if len(hit) < lanes and target not in window[-FWD_RUNS:] and target in vd_poison:
                return number
            vd_poison.discard(target)
            window.append(target)
        return marker

    def expected_entries(self):
        """(entries, marker): the entries before the abort marker (all of them
        without one) and the marker's position or None. From the model's trace;
        a scatter whose runs were cut at slice ends from the bench's walk, which
        must agree with the model on an uncut command."""
        own, own_marker = self.spec_entries()
        if self.boundaries and not self.gather:
            return own, own_marker
        trace = model.gs_trace(self.word, self.pool_before, frozenset(self.poisoned))
        entries, marker = [], None
        for number, unit in enumerate(trace.entries):
            if unit.aborted:
                marker = number
                break
            entry = {"write": int(unit.write), "last": int(unit.last), "aborted": 0,
                     "flags": unit.flags, "wr_inc": unit.wr_inc, "chan": self.chan}
            if unit.write:
                entry.update(addr=unit.addr, codeword=hsiao.encode(unit.word))
            entries.append(entry)
        assert (entries, marker) == (own, own_marker), (
            f"{self.name}: the model's trace {entries} marker {marker} and the bench's walk "
            f"{own} marker {own_marker} disagree")
        return entries, marker

    def spec_entries(self):
        """(entries, marker) by the bench's own walk of the specification."""
        pool = self.pool_before
        fields, lanes = self.fields, self.lanes
        marker = self.expected_marker()
        entries = []
        if self.gather:
            outcome = model.run_command(self.word, pool)
            idx = self.index_values()
            for k, (addr, word) in enumerate(outcome.writes):
                if marker is not None and k == marker:
                    break
                oor = any(v >= self.scalar for v in idx[k * lanes:(k + 1) * lanes])
                entries.append({"write": 1, "last": int(marker is None and k == self.nsteps - 1),
                                "aborted": 0, "flags": FLAG_GATHER_OOR if oor else 0,
                                "wr_inc": 1, "chan": self.chan, "addr": addr,
                                "codeword": hsiao.encode(word)})
            return entries, marker
        idx = self.index_values()
        units = scatter_units(idx, self.count, self.scalar, lanes, self.boundaries)
        image = list(pool)
        applied = 0
        for number, (first, end, target, flags) in enumerate(units):
            if marker is not None and number == marker:
                break
            for i in range(applied, end):
                if idx[i] < self.scalar:
                    addr = fields.vd_head + idx[i] // lanes
                    image[addr] = model.set_lane(image[addr], idx[i] % lanes, self.ew,
                                                 model.get_element(pool, fields.vs1_head, i, self.ew))
            applied = end
            entry = {"write": int(target is not None), "last": int(marker is None and end == self.count),
                     "aborted": 0, "flags": flags, "wr_inc": end - first, "chan": self.chan}
            if target is not None:
                entry["addr"] = fields.vd_head + target
                entry["codeword"] = hsiao.encode(image[fields.vd_head + target])
            entries.append(entry)
        return entries, marker

    def numpy_result(self):
        """Destination words of a command that completes, by NumPy: fancy
        indexing for gather, an element-order loop for scatter."""
        pool, fields, lanes = self.pool_before, self.fields, self.lanes
        dtype = np.uint16 if fields.ew16 else np.uint8
        idx = np.array(self.index_values(), dtype=np.int64)
        if self.gather:
            source_words = ceil_div(self.scalar, lanes)
            source = np.array(model.unpack_elements(pool[fields.vs1_head:fields.vs1_head + source_words],
                                                    self.ew, signed=False), dtype=dtype)
            inside = idx < self.scalar
            picked = np.where(inside, source[np.where(inside, idx, 0)] if len(source) else 0, 0)
            old = model.unpack_elements(pool[fields.vd_head:fields.vd_head + self.nsteps], self.ew,
                                        signed=False)
            result = np.array(old, dtype=dtype)
            result[:self.count] = picked.astype(dtype)
            return {fields.vd_head + k: word for k, word in
                    enumerate(model.pack_elements([int(v) for v in result], self.ew))}
        dest_words = ceil_div(self.scalar, lanes)
        dest = np.array(model.unpack_elements(pool[fields.vd_head:fields.vd_head + dest_words],
                                              self.ew, signed=False), dtype=dtype)
        source = np.array(model.unpack_elements(pool[fields.vs1_head:fields.vs1_head + self.nsteps],
                                                self.ew, signed=False), dtype=dtype)
        for i in range(self.count):
            if idx[i] < self.scalar:
                dest[idx[i]] = source[i]
        return {fields.vd_head + k: word for k, word in
                enumerate(model.pack_elements([int(v) for v in dest], self.ew))}


class Foreign:
    """A slice of an element-wise command on another channel: the unit sees
    no start, the lane datapath pushes into the write queue."""

    def __init__(self, length):
        self.length = length
        self.in_seq = False


# ---------------------------------------------------------------------------
# The bench
# ---------------------------------------------------------------------------
class GsBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.channels = int(dut.CHANNELS.value)
        self.nreg = int(dut.NREG.value)
        self.slice = int(dut.SLICE.value)
        self.cycle = 0
        # Pool
        self.mem = [rng.getrandbits(VLEN) for _ in range(self.nreg)]
        self.uncorr = set()
        self.corr = set()
        self.write_log = {}        # cycle -> address written (any requester)
        self.rsp_due = {}          # cycle -> response fields
        # Port and queue behaviour knobs
        self.grant_rate = 1.0      # chance the unit's request is granted, when the port is free
        self.busy_rate = 0.0       # chance a higher requester takes the port
        self.ready_low_rate = 0.0  # chance the lane datapath holds the second input
        self.foreign_rate = 0.0    # chance the preload is an element-wise slice
        self.foreign_left = 0
        self.pre_delays = (0, 1, 2, 3)
        self.switch_gaps = (0, 1, 2)
        self.noise_rate = 0.3      # other requesters' responses on the bus
        # Pool window: one access at a time, ranked below the write queue and
        # above the unit; the next request follows the previous response.
        self.window = False        # the window stream runs
        self.win_next = 0          # first cycle of the next request
        self.win_wait = 0          # cycles the standing request has waited
        self.win_wq_grants = 0     # write-queue grants in the current wait
        self.win_waits = []        # wait of every granted window access
        self.win_wq_most = 0       # most write-queue grants in one wait
        self.win_gap_takes = 0     # credits the unit took between window requests
        # Sequencer
        self.credits = WQ_DEPTH
        self.cur = None            # current context: dict
        self.preload = None
        self.pending_start = None  # (cycle, context)
        self.dropped = None        # (cycle, context) of a context dropped this cycle
        self.abort_level = 0
        self.takes = []            # (cycle, command) of every credit the unit took
        self.gs_entries = []       # every entry the unit pushed, in order
        self.queue = []            # write queue model: entries with 'owner'
        self.dp_due = []           # cycles of lane-datapath pushes in flight
        # Scheduler
        self.waiting = {chan: [] for chan in range(self.channels)}  # command queues
        self.active = {}           # chan -> GsCommand
        self.install_after = {chan: 0 for chan in range(self.channels)}
        self.commands = []
        self.rr = 0
        self.pending_req = None
        self.pending_entry = None
        self.port_used = []        # per cycle: the port granted anyone of the bench
        self.last_done = None      # (cycle, channel) of the last done
        self.gapless_switches = 0  # starts of another channel in the cycle after a done
        self.budget_checked = 0    # slices that ran with a preload waiting from their start
        self.most_slots = (0, 0)   # (slots, budget) of the fullest such slice
        self.idle_notes = {}       # idle cycle -> (credits, queue level, entries in the unit, entry offered)
        self.errors = []
        self.max_queue = 0
        self.parity_pulses = 0     # gs_fe_parity_err_o pulses

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        for name in ("seq_gs_start_i", "seq_gs_chan_i", "seq_gs_next_step_i", "seq_gs_run_i",
                     "seq_gs_pre_live_i", "seq_gs_credit_avail_i", "sched_gs_abort_i",
                     "arb_gs_grant_i", "pool_gs_rsp_i", "wq_gs_ready_i", "fe_gs_win_req_i"):
            getattr(dut, name).value = 0
        for chan in range(self.channels):
            dut.sched_gs_info_i[chan].value = 0
        await Timer(1, unit="ns")
        for handle, layout in ((dut.gs_arb_req_o, REQ_FIELDS), (dut.pool_gs_rsp_i, RSP_FIELDS),
                               (dut.gs_wq_entry_o, ENTRY_FIELDS),
                               (dut.sched_gs_info_i[0], INFO_FIELDS)):
            assert len(handle) == width(layout), (
                f"{handle._name} is {len(handle)} bits, the bench's layout {width(layout)}")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(watchdog(dut, MAX_CYCLES))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def fail(self, message):
        raise AssertionError(f"cycle {self.cycle}: {message}")

    # -- commands ----------------------------------------------------------------
    def add(self, chan, word, name="", poison=(), corrected=(), indices=None):
        cmd = GsCommand(chan, word, name)
        cmd.index_words = []
        if indices is not None:
            head = cmd.fields.vs2_head
            cmd.index_words = [(head + k, value) for k, value in
                               enumerate(model.pack_elements(list(indices), model.INDEX_BITS))]
        cmd.poison_request = set(poison)
        cmd.corrected_request = set(corrected)
        self.waiting[chan].append(cmd)
        self.commands.append(cmd)
        return cmd

    def install(self):
        for chan in range(self.channels):
            if chan in self.active or not self.waiting[chan] or self.cycle < self.install_after[chan]:
                continue
            cmd = self.waiting[chan].pop(0)
            for addr, value in cmd.index_words:
                self.mem[addr] = value
            self.uncorr |= cmd.poison_request
            self.corr |= cmd.corrected_request
            cmd.pool_before = list(self.mem)
            cmd.poisoned = set(self.uncorr)
            cmd.state = "active"
            cmd.install_cycle = self.cycle
            self.active[chan] = cmd
            self.dut.sched_gs_info_i[chan].value = pack(cmd.info, INFO_FIELDS)

    def runnable(self):
        return [cmd for cmd in self.active.values()
                if cmd.state == "active" and not cmd.in_seq and not cmd.all_issued
                and cmd.abort_cycle is None and not cmd.abandoned]

    def pick(self):
        candidates = self.runnable()
        if candidates and self.foreign_left and self.rng.random() < self.foreign_rate:
            self.foreign_left -= 1
            return Foreign(self.rng.randint(4, 30))
        if not candidates:
            return None
        chosen = min(candidates, key=lambda cmd: (cmd.chan - self.rr) % 8)
        self.rr = (chosen.chan + 1) % 8
        return chosen

    def busy(self):
        return bool(self.cur or self.preload or self.pending_start or self.queue or self.dp_due
                    or self.runnable() or any(self.waiting.values())
                    or len(self.gs_entries) < len(self.takes) or self.rsp_due
                    or any(cmd.state == "active" for cmd in self.active.values()))

    # -- one clock -----------------------------------------------------------------
    async def step(self):
        dut, rng = self.dut, self.rng
        await ReadOnly()
        valid = int(dut.gs_arb_valid_o.value)
        request = unpack(int(dut.gs_arb_req_o.value), REQ_FIELDS) if valid else None
        wq_valid = int(dut.gs_wq_valid_o.value)
        entry = unpack(int(dut.gs_wq_entry_o.value), ENTRY_FIELDS) if wq_valid else None
        await Timer(1, unit="ns")
        now = self.cycle
        self.install()
        # Sequencer: start a context, keep it running, choose a preload.
        start = False
        if self.pending_start is not None and self.pending_start[0] <= now:
            context = self.pending_start[1]
            self.pending_start = None
            self.begin(context)
            start = isinstance(context["cmd"], GsCommand)
        if self.cur is None and self.pending_start is None:
            if self.preload is not None:
                self.pending_start = (now + 1, self.preload)
                self.preload = None
            else:
                chosen = self.pick()
                if chosen is not None:
                    chosen.in_seq = True
                    self.pending_start = (now + 1, {"cmd": chosen})
        if self.cur is not None and self.preload is None and now >= self.cur["preload_at"]:
            chosen = self.pick()
            if chosen is not None:
                chosen.in_seq = True
                self.preload = {"cmd": chosen}
        gs_cur = self.cur if self.cur is not None and isinstance(self.cur["cmd"], GsCommand) else None
        run = gs_cur is not None
        pre_live = self.preload is not None
        if start and run:
            gs_cur["pre_live_at_start"] = pre_live
        if self.cur is not None and isinstance(self.cur["cmd"], Foreign):
            if now >= self.cur["until"]:
                self.cur["cmd"].in_seq = False
                self.cur = None
        dut.seq_gs_start_i.value = int(start)
        dut.seq_gs_run_i.value = int(run)
        dut.seq_gs_pre_live_i.value = int(pre_live)
        dut.seq_gs_chan_i.value = gs_cur["cmd"].chan if run else rng.randrange(8)
        dut.seq_gs_next_step_i.value = gs_cur["start_step"] if start else rng.getrandbits(13)
        avail = self.credits > 0
        dut.seq_gs_credit_avail_i.value = int(avail)
        dut.sched_gs_abort_i.value = self.abort_level
        win_req = self.window and now >= self.win_next
        dut.fe_gs_win_req_i.value = int(win_req)
        # Lane datapath: credits taken in element-wise slices, pushes later. A
        # step's entry needs its reads granted, which rank below the window.
        dp_push = bool(self.dp_due and self.dp_due[0] <= now)
        if dp_push:
            self.dp_due.pop(0)
        foreign_now = self.cur is not None and isinstance(self.cur["cmd"], Foreign)
        dp_take = foreign_now and self.credits > 0 and not win_req and rng.random() < 0.5
        ready = not dp_push and rng.random() >= self.ready_low_rate
        dut.wq_gs_ready_i.value = int(ready)
        # Port: a higher requester, then the write queue, then the unit.
        head = self.queue[0] if self.queue else None
        other = rng.random() < self.busy_rate
        wq_grant = head is not None and head["write"] and not other
        win_grant = win_req and not other and not wq_grant
        gs_grant = bool(valid and not other and not wq_grant and not win_req
                        and rng.random() < self.grant_rate)
        dut.arb_gs_grant_i.value = int(gs_grant)
        # Pool responses: the unit's, else other requesters' traffic.
        rsp = self.rsp_due.pop(now, None)
        if rsp is None:
            if rng.random() < self.noise_rate:
                rsp = {"valid": 1, "src": rng.choice([SRC_FIX, SRC_SCRUB, SRC_BUS, SRC_CMD]),
                       "addr": rng.randrange(self.nreg), "tag": rng.getrandbits(21),
                       "data": rng.getrandbits(64), "codeword": rng.getrandbits(72),
                       "corrected": rng.randrange(2), "uncorrectable": rng.randrange(2),
                       "syndrome": rng.getrandbits(8)}
            else:
                rsp = {"valid": 0, "src": SRC_GS, "addr": rng.randrange(self.nreg),
                       "tag": rng.getrandbits(21), "data": rng.getrandbits(64),
                       "uncorrectable": rng.randrange(2)}
        else:
            rsp["stale"] = int(any(self.write_log.get(c) == rsp["addr"] for c in (now - 1, now - 2)))
            if rsp["stale"]:
                self.fail(f"read of {rsp['addr']} granted while a write to it was in flight")
        dut.pool_gs_rsp_i.value = pack(rsp, RSP_FIELDS)
        await Timer(1, unit="ns")
        await ReadOnly()
        # Outputs of this cycle.
        valid_again = int(dut.gs_arb_valid_o.value)
        wq_valid_again = int(dut.gs_wq_valid_o.value)
        take = int(dut.gs_seq_credit_take_o.value)
        done = int(dut.gs_seq_done_o.value)
        done_step = int(dut.gs_seq_next_step_o.value)
        done_all = int(dut.gs_seq_all_issued_o.value)
        abort_valid = int(dut.gs_sched_abort_valid_o.value)
        abort_chan = int(dut.gs_sched_abort_chan_o.value)
        abort_code = int(dut.gs_sched_abort_code_o.value)
        self.parity_pulses += int(dut.gs_fe_parity_err_o.value)
        if valid_again != valid or wq_valid_again != wq_valid:
            self.fail("port or write-queue valid changed with the cycle's inputs (not from flops)")
        # Request rules.
        dropped_now = self.dropped is not None and self.dropped[0] == now
        if valid and not run and not dropped_now:
            self.fail(f"port request with no gather/scatter context current: {request}")
        # A waiting request may go only when its context is dropped or its
        # command has just been reported aborted.
        excused = (self.dropped is not None and self.dropped[0] in (now, now - 1)) or any(
            cmd.abort_cycle is not None and now - cmd.abort_cycle <= 1 for cmd in self.active.values())
        if self.pending_req is not None and request != self.pending_req and not excused:
            self.fail(f"request changed or withdrawn while waiting: {self.pending_req} -> {request}")
        self.pending_req = request if valid and not gs_grant else None
        if self.pending_entry is not None and entry != self.pending_entry:
            self.fail(f"entry changed or withdrawn while waiting: {self.pending_entry} -> {entry}")
        self.pending_entry = entry if wq_valid and not ready else None
        if done and not run:
            self.fail("done without a running context")
        if done and valid:
            self.fail("done while a port request is still pending")
        if take and not avail:
            self.fail("credit taken while none is available")
        if take and not run:
            self.fail("credit taken with no context running")
        if take and done:
            self.fail("credit taken in the done cycle")
        if take and win_req:
            self.fail("credit taken while a pool window request stands")
        # Bookkeeping in the order the rising edge applies it.
        if gs_cur is not None:
            if not valid:
                gs_cur["idle"] += 1
        self.port_used.append(bool(gs_grant or wq_grant or other or win_grant))
        if win_grant:
            # A read answers three cycles after its grant and the next request
            # is accepted after the response; a write answers in the next cycle
            # and its request waits one cycle of range check.
            self.win_waits.append(self.win_wait)
            self.win_wait = self.win_wq_grants = 0
            self.win_next = now + rng.choice((4, 5)) + rng.choice((0, 0, 0, 1, 3))
        elif win_req:
            self.win_wait += 1
            self.win_wq_grants += int(wq_grant)
            self.win_wq_most = max(self.win_wq_most, self.win_wq_grants)
        elif take and self.window:
            self.win_gap_takes += 1
        if not self.port_used[-1] and run:
            # Why the port idles: credits left, queue level, entries in the
            # unit's pipeline (credit taken, not pushed yet).
            self.idle_notes[now] = (self.credits, len(self.queue),
                                    len(self.takes) - len(self.gs_entries), wq_valid)
        if gs_grant:
            owner = gs_cur if run else (self.dropped[1] if dropped_now else None)
            self.read_granted(owner, request)
        if take:
            self.takes.append((now, gs_cur["cmd"]))
            gs_cur["cmd"].take_ids.append(len(self.takes) - 1)
            gs_cur["takes"].append(len(self.takes) - 1)
        taken = take + int(dp_take)
        if dp_take:
            self.dp_due.append(now + rng.randint(3, 6))
            self.dp_due.sort()
        # Write queue: a push from the datapath or the unit, the head leaves.
        if dp_push:
            self.queue.append({"owner": None, "write": int(rng.random() < 0.8),
                               "addr": self.nreg - 1 - rng.randrange(4), "data": rng.getrandbits(64)})
        elif wq_valid and ready:
            self.gs_pushed(entry)
        self.max_queue = max(self.max_queue, len(self.queue))
        if len(self.queue) > WQ_DEPTH:
            self.fail(f"write queue holds {len(self.queue)} entries: a credit was overdrawn")
        leaving = None
        if head is not None and (wq_grant or not head["write"]):
            leaving = self.queue.pop(0)
            self.entry_left(leaving)
        self.credits += (1 if leaving is not None else 0) - taken
        if done:
            self.context_done(gs_cur, done_step, done_all)
        if abort_valid:
            self.abort_pulse(abort_chan, abort_code)
        self.cycle += 1
        await FallingEdge(dut.clk_i)

    # -- sequencer events ------------------------------------------------------------
    def begin(self, context):
        cmd = context["cmd"]
        now = self.cycle
        context.update(start=now, takes=[], grants=0, idle=0,
                       preload_at=now + self.rng.choice(self.pre_delays))
        self.cur = context
        if isinstance(cmd, Foreign):
            context["until"] = now + cmd.length
            return
        if cmd.abort_cycle is not None or cmd.abandoned:
            # Dropped before it became current.
            cmd.in_seq = False
            self.cur = None
            return
        context["start_step"] = cmd.progress
        if self.last_done is not None and self.last_done[0] == now - 1 and self.last_done[1] != cmd.chan:
            self.gapless_switches += 1
        if cmd.start_cycle is None:
            cmd.start_cycle = now
        cmd.slices.append(context)

    def context_done(self, context, next_step, all_issued):
        cmd = context["cmd"]
        where = f"done of {cmd.name or cmd.chan} (slice from step {context['start_step']})"
        context["end"] = self.cycle
        self.last_done = (self.cycle, cmd.chan)
        context["next_step"] = next_step
        context["all_issued"] = all_issued
        if not context["start_step"] < next_step <= cmd.nsteps:
            self.fail(f"{where}: next_step {next_step} of {cmd.nsteps} registers")
        if all_issued != int(next_step == cmd.nsteps):
            self.fail(f"{where}: all_issued {all_issued} at next_step {next_step} of {cmd.nsteps}")
        if not all_issued:
            if self.preload is None:
                self.fail(f"{where}: the slice ended at step {next_step} with no preload waiting")
            cmd.boundaries.add(next_step * cmd.lanes)
        if cmd.gather and cmd.abort_cycle is None and len(cmd.take_ids) != next_step:
            self.fail(f"{where}: {len(cmd.take_ids)} entries committed for {next_step} registers")
        cmd.progress = next_step
        cmd.all_issued = bool(all_issued)
        cmd.in_seq = False
        self.cur = None
        if self.preload is not None:
            self.pending_start = (self.cycle + 1 + self.rng.choice(self.switch_gaps), self.preload)
            self.preload = None

    def abort_pulse(self, chan, code):
        cmd = self.active.get(chan)
        if cmd is None or cmd.state != "active":
            self.fail(f"abort pulse for channel {chan}, which has no active command")
        if code not in (model.ERR_UNCORRECTABLE, model.ERR_GS_PARITY):
            self.fail(f"abort code {code} for channel {chan}")
        if cmd.abort_code is None:
            cmd.abort_code = code
        cmd.abort_pulses += 1
        if cmd.abort_pulses > 1:
            self.fail(f"second abort pulse for the command on channel {chan}")
        cmd.abort_cycle = self.cycle
        self.abort_level |= 1 << chan
        self.drop(chan, self.cycle + 1)

    def drop(self, chan, at):
        """The scheduler's abort level drops the channel's contexts at once:
        run is low from cycle `at`."""
        if self.cur is not None and getattr(self.cur["cmd"], "chan", None) == chan:
            self.dropped = (at, self.cur)
            self.cur["end"] = at
            self.cur["cmd"].in_seq = False
            self.cur = None
        if self.preload is not None and getattr(self.preload["cmd"], "chan", None) == chan:
            self.preload["cmd"].in_seq = False
            self.preload = None
        if self.pending_start is not None and getattr(self.pending_start[1]["cmd"], "chan", None) == chan:
            self.pending_start[1]["cmd"].in_seq = False
            self.pending_start = None

    def scheduler_abort(self, chan):
        """Abort a channel from outside the unit (the test's own decision)."""
        cmd = self.active[chan]
        cmd.abandoned = True
        cmd.abandon_cycle = self.cycle
        self.abort_level |= 1 << chan
        self.drop(chan, self.cycle)

    # -- port and queue events ---------------------------------------------------------
    def read_granted(self, context, request):
        if context is None:
            self.fail(f"read granted with no context: {request}")
        cmd = context["cmd"]
        tag = unpack(request["tag"], TAG_FIELDS)
        addr, opnd = request["addr"], tag["opnd"]
        where = f"read of {addr} (operand {opnd}) for {cmd.name or cmd.chan}"
        if request["we"]:
            self.fail(f"{where}: the unit issued a write")
        if cmd.abort_cycle is not None and self.cycle > cmd.abort_cycle:
            self.fail(f"{where}: granted after the unit reported the command's abort")
        name = {OPND_VS1: "vs1", OPND_VS2: "vs2", OPND_VD: "vd"}.get(opnd)
        span = cmd.ranges.get(name) if name else None
        if span is None or not span[0] <= addr <= span[1]:
            self.fail(f"{where}: outside the operand's range {span}")
        if opnd == OPND_VD and cmd.gather and (
                cmd.count % cmd.lanes == 0 or addr != cmd.fields.vd_head + cmd.nsteps - 1):
            self.fail(f"{where}: a gather reads only a partial last destination register")
        if opnd == OPND_VD and any(entry["owner"] is not None and entry["write"]
                                   and entry["addr"] == addr for entry in self.queue):
            self.fail(f"{where}: merge read while the unit's write of that word waits in the "
                      f"write queue")
        cmd.reads[(opnd, addr)] += 1
        cmd.grant_cycles.append(self.cycle)
        context["grants"] += 1
        data = self.mem[addr]
        rsp = {"valid": 1, "src": SRC_GS, "addr": addr, "tag": request["tag"], "data": data,
               "codeword": hsiao.encode(data), "corrected": 0, "uncorrectable": 0, "syndrome": 0}
        if addr in self.uncorr:
            bits = self.rng.sample(range(72), 2)
            garbled = hsiao.encode(data) ^ (1 << bits[0]) ^ (1 << bits[1])
            rsp.update(data=garbled & WORD_MASK, codeword=garbled, uncorrectable=1,
                       syndrome=hsiao.syndrome(garbled))
        elif addr in self.corr:
            bit = self.rng.randrange(72)
            rsp.update(corrected=1, syndrome=hsiao.COLUMNS[bit])
        self.rsp_due[self.cycle + READ_LATENCY] = rsp

    def gs_pushed(self, entry):
        number = len(self.gs_entries)
        if number >= len(self.takes):
            self.fail(f"entry {number} pushed without a credit taken for it: {entry}")
        cmd = self.takes[number][1]
        entry["owner"] = cmd
        entry["cycle"] = self.cycle
        if entry["chan"] != cmd.chan:
            self.fail(f"entry {number} names channel {entry['chan']}, its credit was taken for "
                      f"channel {cmd.chan}")
        if entry["write"]:
            span = cmd.ranges["vd"]
            if span is None or not span[0] <= entry["addr"] <= span[1]:
                self.fail(f"entry of {cmd.name or cmd.chan} writes {entry['addr']}, outside vd {span}")
            if entry["codeword"] != hsiao.encode(entry["codeword"] & WORD_MASK):
                self.fail(f"entry of {cmd.name or cmd.chan} at {entry['addr']}: not a codeword")
        self.gs_entries.append(entry)
        cmd.entries.append(entry)
        self.queue.append(entry)

    def entry_left(self, entry):
        cmd = entry["owner"]
        if entry["write"]:
            addr = entry["addr"]
            self.mem[addr] = entry["codeword"] & WORD_MASK if cmd is not None else entry["data"]
            self.uncorr.discard(addr)
            self.corr.discard(addr)
            self.write_log[self.cycle] = addr
            self.write_log.pop(self.cycle - 8, None)
        if cmd is None:
            return
        if entry["write"]:
            cmd.written += entry["wr_inc"]
            cmd.last_write_cycle = self.cycle
        cmd.flags |= entry["flags"]
        if entry["last"]:
            if cmd.state != "active":
                self.fail(f"second last entry for {cmd.name or cmd.chan}")
            cmd.state = "retired"
            cmd.retire_cycle = self.cycle
            cmd.retired_aborted = entry["aborted"]

    def retire_bookkeeping(self):
        """Channels whose command retired, or was abandoned and drained, take
        their next command a few cycles later; the abort level clears."""
        for chan, cmd in list(self.active.items()):
            drained = len(self.gs_entries) == len(self.takes) and not any(
                entry["owner"] is cmd for entry in self.queue)
            if cmd.state == "retired" and drained:
                self.abort_level &= ~(1 << chan)
                del self.active[chan]
                self.install_after[chan] = self.cycle + 3
            elif cmd.abandoned and drained and not cmd.in_seq and self.cycle > cmd.abandon_cycle + 20:
                cmd.state = "retired"
                self.abort_level &= ~(1 << chan)
                del self.active[chan]
                self.install_after[chan] = self.cycle + 3

    async def run(self, limit=60000):
        for _ in range(limit):
            self.retire_bookkeeping()
            if not self.busy():
                break
            await self.step()
        else:
            states = {cmd.name or cmd.chan: (cmd.state, cmd.progress, len(cmd.entries))
                      for cmd in self.commands if cmd.state != "retired"}
            raise AssertionError(f"commands not finished after {limit} cycles: {states}")
        for _ in range(6):
            await self.step()
        assert len(self.gs_entries) == len(self.takes), (
            f"{len(self.takes)} credits taken, {len(self.gs_entries)} entries pushed")
        assert self.credits == WQ_DEPTH, f"credit counter at {self.credits} after the drain"

    # -- checks after the run ------------------------------------------------------------
    def check_command(self, cmd, alone=False):
        name = cmd.name or f"channel {cmd.chan}"
        if cmd.abandoned:
            # Whatever it wrote before the drop is its own correct result.
            outcome = dict(model.run_command(cmd.word, cmd.pool_before).writes)
            for entry in cmd.entries:
                if entry["write"] and cmd.gather:
                    assert entry["codeword"] & WORD_MASK == outcome[entry["addr"]], (
                        f"{name}: dropped command wrote a wrong word at {entry['addr']}")
            return None
        entries, marker = cmd.expected_entries()
        got = cmd.entries
        keys = ("write", "last", "aborted", "flags", "wr_inc", "chan", "addr", "codeword")
        for number, want in enumerate(entries):
            assert number < len(got), f"{name}: {len(got)} entries, expected at least {len(entries)}"
            have = {key: got[number][key] for key in keys if key in want}
            assert have == {key: want[key] for key in keys if key in want}, (
                f"{name}: entry {number}: got {have}, expected {want}")
        if marker is None:
            assert len(got) == len(entries), f"{name}: {len(got)} entries, expected {len(entries)}"
            assert cmd.abort_pulses == 0, f"{name}: aborted with no poisoned word"
            assert cmd.retired_aborted == 0, f"{name}: retired as aborted"
        else:
            assert cmd.abort_pulses == 1, f"{name}: {cmd.abort_pulses} abort pulses, expected one"
            assert len(got) > len(entries), f"{name}: no marker entry after {len(entries)} entries"
            mark = got[len(entries)]
            assert (mark["write"], mark["last"], mark["aborted"], mark["flags"]) == (0, 1, 1, 0), (
                f"{name}: marker entry {len(entries)} is {mark}")
            for later in got[len(entries) + 1:]:
                assert (later["write"], later["last"], later["flags"]) == (0, 0, 0), (
                    f"{name}: entry after the marker is {later}")
            limit = cmd.nsteps if cmd.gather else cmd.count
            assert len(got) <= limit, f"{name}: {len(got)} entries for {limit} write units"
        written = sum(e["wr_inc"] for e in entries if e["write"])
        assert cmd.written == written, f"{name}: WRITTEN {cmd.written}, expected {written}"
        flags = 0
        for entry in entries:
            flags |= entry["flags"]
        assert cmd.flags == flags, f"{name}: flags {cmd.flags}, expected {flags}"
        assert cmd.state == "retired", f"{name}: never retired"
        # Index words: each read once per command (an aborted one may stop early).
        for w in range(ceil_div(cmd.count, 4)):
            reads = cmd.reads[(OPND_VS2, cmd.fields.vs2_head + w)]
            if marker is None:
                assert reads == 1, f"{name}: index word {w} read {reads} times"
            else:
                assert reads <= 1, f"{name}: index word {w} read {reads} times"
        if not cmd.gather:
            for k in range(cmd.nsteps):
                reads = cmd.reads[(OPND_VS1, cmd.fields.vs1_head + k)]
                assert reads <= 1 and (reads == 1 or marker is not None), (
                    f"{name}: source register {k} read {reads} times")
        if marker is None:
            # The model's result, NumPy's and the written units' agree.
            outcome = model.run_command(cmd.word, cmd.pool_before)
            by_numpy = cmd.numpy_result()
            by_model = {addr: cmd.pool_before[addr] for addr in by_numpy}
            by_model.update(outcome.writes)
            assert by_model == by_numpy, f"{name}: model and NumPy disagree"
            by_units = {}
            for entry in entries:
                if entry["write"]:
                    by_units[entry["addr"]] = entry["codeword"] & WORD_MASK
            assert by_units == {a: w for a, w in outcome.writes
                                if w != cmd.pool_before[a] or a in by_units}, (
                f"{name}: the specified write units do not give the model's result")
            assert outcome.flags == flags, f"{name}: model flags {outcome.flags}, spec entries {flags}"
            if not cmd.boundaries:
                assert outcome.written == written, (
                    f"{name}: the model's WRITTEN {outcome.written}, its entries give {written}")
        # Slots: reads issued plus writes committed, per slice.
        budget = max(SLICE_FACTOR * self.slice, cmd.worst)
        total = 0
        for context in cmd.slices:
            writes = sum(1 for take in context["takes"]
                         if take < len(self.gs_entries) and self.gs_entries[take]["write"])
            context["slots"] = context["grants"] + writes
            total += context["slots"]
            if context.get("pre_live_at_start") and "next_step" in context:
                self.budget_checked += 1
                self.most_slots = max(self.most_slots, (context["slots"], budget))
                assert context["slots"] <= budget, (
                    f"{name}: slice from step {context['start_step']} used {context['slots']} "
                    f"slots with a preload waiting, budget {budget}")
        if alone and marker is None:
            reference = model.gs_slot_count(cmd.word, cmd.pool_before)
            parts = {"index": reference.index_reads, "source": reference.source_reads,
                     "dest": reference.dest_reads, "writes": reference.writes,
                     "total": reference.total}
            assert parts == slot_parts(cmd.word, cmd.pool_before), (
                f"{name}: the model's S {parts} and the bench's {slot_parts(cmd.word, cmd.pool_before)}"
                " disagree")
            reads = Counter()
            for (opnd, _), times in cmd.reads.items():
                reads[opnd] += times
            got_parts = {"index": reads[OPND_VS2], "source": reads[OPND_VS1],
                         "dest": reads[OPND_VD], "writes": sum(e["write"] for e in cmd.entries)}
            assert total == parts["total"] and all(got_parts[k] == parts[k] for k in got_parts), (
                f"{name}: slots {got_parts} (total {total}), S {parts}")
            assert len(cmd.slices) == 1, f"{name}: {len(cmd.slices)} slices while alone"
        return marker

    def check_pool(self, initial):
        """The whole pool: the initial words with every command's expected
        writes applied, and nothing else written (other than the datapath's
        scratch words at the top of the pool)."""
        expected = list(initial)
        for cmd in sorted(self.commands, key=lambda c: c.install_cycle):
            for addr, value in cmd.index_words:
                expected[addr] = value
            if cmd.abandoned:
                for entry in cmd.entries:
                    if entry["write"]:
                        expected[entry["addr"]] = entry["codeword"] & WORD_MASK
                continue
            entries, _ = cmd.expected_entries()
            for entry in entries:
                if entry["write"]:
                    expected[entry["addr"]] = entry["codeword"] & WORD_MASK
        scratch = set(range(self.nreg - 4, self.nreg))
        for addr in range(self.nreg):
            if addr in scratch:
                continue
            assert self.mem[addr] == expected[addr], (
                f"pool word {addr}: {self.mem[addr]:#018x}, expected {expected[addr]:#018x}")


# ---------------------------------------------------------------------------
# Command builders
# ---------------------------------------------------------------------------
def gs_word(opcode, ew16, vd, vs1, vs2, count, scalar, tag=0):
    return model.encode(opcode=opcode, ew16=ew16, vd_head=vd, vs1_head=vs1, vs2_head=vs2,
                        count=count, scalar=scalar, tag=tag)


def index_pattern(rng, kind, count, scalar, lanes):
    """Index vectors of the directed cases."""
    top = max(scalar, 1)
    if kind == "identity":
        return [i % top for i in range(count)]
    if kind == "random":
        return [rng.randrange(top) for _ in range(count)]
    if kind == "equal":
        value = rng.randrange(top)
        return [value] * count
    if kind == "alternating":
        first = rng.randrange(top)
        second = (first + lanes) % top if top > lanes else first
        return [first if i % 2 == 0 else second for i in range(count)]
    if kind == "edge":
        return [rng.choice([scalar, scalar - 1 if scalar else 0, 0]) for _ in range(count)]
    if kind == "oor":
        return [rng.randrange(scalar, 65536) for _ in range(count)]
    if kind == "duplicates":
        value = rng.randrange(top)
        return [value if rng.random() < 0.4 else rng.randrange(top) for _ in range(count)]
    if kind == "mixed":
        return [rng.randrange(top) if rng.random() < 0.8 else rng.randrange(scalar, 65536)
                for _ in range(count)]
    raise ValueError(kind)


class Layout:
    """Regions of the pool for one channel's commands: index, source and
    destination groups that never overlap each other or other channels'."""

    def __init__(self, bench, chan, parts):
        region = (bench.nreg - 8) // parts
        self.base = chan * region
        self.size = region


def place(bench, layout, opcode, ew16, count, scalar, index_words):
    """Heads for a command in a layout: vs2 first, then vs1, then vd."""
    lanes = 4 if ew16 else 8
    vs2 = layout.base
    if opcode == model.OP_GATHER:
        vs1 = vs2 + index_words
        vd = vs1 + max(ceil_div(scalar, lanes), 0)
        end = vd + ceil_div(count, lanes)
    else:
        vs1 = vs2 + index_words
        vd = vs1 + ceil_div(count, lanes)
        end = vd + ceil_div(scalar, lanes)
    assert end <= layout.base + layout.size, "command does not fit its layout"
    return vd, vs1, vs2


def fitting_case(bench, rng, layout, opcode, ew16, count=None, scalar=None):
    """A random count and scalar whose groups fit the layout."""
    lanes = 4 if ew16 else 8
    for _ in range(200):
        n = count if count is not None else rng.randint(1, 12 * lanes)
        s = scalar if scalar is not None else rng.randint(1, 12 * lanes)
        need = ceil_div(n, 4) + ceil_div(n, lanes) + ceil_div(s, lanes)
        if need <= layout.size:
            return n, s
    raise AssertionError("no case fits the layout")


def make_command(bench, rng, layout, opcode, ew16, kind, count, scalar):
    lanes = 4 if ew16 else 8
    vd, vs1, vs2 = place(bench, layout, opcode, ew16, count, scalar, ceil_div(count, 4))
    indices = index_pattern(rng, kind, count, scalar, lanes)
    word = gs_word(opcode, ew16, vd, vs1, vs2, count, scalar, tag=rng.getrandbits(8))
    return word, indices


async def new_bench(dut, seed):
    bench = GsBench(dut, random.Random(seed))
    await bench.start()
    return bench


def report(dut, bench, label):
    dut._log.info(f"{label}: {len(bench.takes)} entries, {bench.cycle} cycles, "
                  f"deepest queue {bench.max_queue}")
    for message in sorted(set(bench.errors)):
        dut._log.warning(message)


def refresh(bench, rng, layout):
    """Fresh random words in a layout for the next case."""
    for addr in range(layout.base, layout.base + layout.size):
        bench.mem[addr] = rng.getrandbits(VLEN)


def add_random(bench, rng, chan, layout, name, count=None, kinds=None, registers=None, **extra):
    opcode = rng.choice([model.OP_GATHER, model.OP_SCATTER])
    ew16 = rng.randrange(2)
    if registers is not None:
        lanes = 4 if ew16 else 8
        count = registers * lanes - rng.randrange(lanes)
    count, scalar = fitting_case(bench, rng, layout, opcode, ew16, count)
    kind = rng.choice(kinds or DIRECTED_KINDS)
    word, indices = make_command(bench, rng, layout, opcode, ew16, kind, count, scalar)
    return bench.add(chan, word, f"{name} {model.OP_NAMES[opcode]} {kind}", indices=indices,
                     **extra)


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
DIRECTED_KINDS = ("identity", "random", "equal", "alternating", "edge", "oor", "duplicates",
                  "mixed")


async def directed(dut, opcode, seed):
    """Every directed index shape at both widths, each command alone with the
    port free: results, entries, S and the idle bound."""
    bench = await new_bench(dut, seed)
    rng = bench.rng
    layout = Layout(bench, 0, 1)
    over_bound = []
    cases = []
    for ew16 in (0, 1):
        lanes = 4 if ew16 else 8
        for kind in DIRECTED_KINDS:
            for count, scalar in ((5 * lanes, 3 * lanes), (5 * lanes + 3, 2 * lanes + 1),
                                  (1, lanes), (lanes - 1, 1)):
                cases.append((ew16, kind, count, scalar))
        cases.append((ew16, "oor", 3 * lanes + 1, 0))              # s = 0: all out of range
        cases.append((ew16, "random", 1, 1))                         # count 1
        cases.append((ew16, "random", 40 * lanes + 1, 4 * lanes))   # several budgets, partial tail
    for ew16, kind, count, scalar in cases:
        count, scalar = fitting_case(bench, rng, layout, opcode, ew16, count, scalar)
        name = f"{model.OP_NAMES[opcode]} {kind} ew{16 if ew16 else 8} n={count} s={scalar}"
        word, indices = make_command(bench, rng, layout, opcode, ew16, kind, count, scalar)
        initial = list(bench.mem)
        cmd = bench.add(0, word, name, indices=indices)
        await bench.run()
        bench.check_command(cmd, alone=True)
        bench.check_pool(initial)
        # The port idles at most IDLE_LIMIT cycles over the command, from its
        # start to its last write (grants always available).
        end = cmd.last_write_cycle if cmd.last_write_cycle is not None else cmd.retire_cycle
        idle = bench.port_used[cmd.start_cycle:end + 1].count(False)
        if idle > IDLE_LIMIT:
            gaps = [(c, bench.idle_notes.get(c)) for c in range(cmd.start_cycle, end + 1)
                    if not bench.port_used[c]]
            dut._log.info(f"{name}: idle port cycles (credits, queue, in the unit, offered) {gaps}")
            # Collected, so the other cases still run; the test fails at the end.
            over_bound.append(f"{name}: the port idled {idle} cycles between the command's start "
                              f"and its last write (the unit had no request in "
                              f"{cmd.slices[0]['idle']} cycles of its run)")
        dut._log.info(f"{name}: {len(cmd.entries)} entries, {sum(c['slots'] for c in cmd.slices)} "
                      f"slots, port idle {idle}, unit without a request "
                      f"{sum(c['idle'] for c in cmd.slices)}, "
                      f"{end - cmd.start_cycle + 1} cycles to the last write")
        bench.commands = []
        refresh(bench, rng, layout)
    report(dut, bench, f"directed {model.OP_NAMES[opcode]}")
    assert not over_bound, f"{len(over_bound)} of {len(cases)} cases over the idle bound: {over_bound}"


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def directed_gather(dut):
    """Gather: identity, random, all-equal, alternating words, index s and
    s - 1, all out of range, s = 0, count 1, partial tails; alone, port free."""
    await directed(dut, model.OP_GATHER, 11)


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def directed_scatter(dut):
    """Scatter: the same shapes, duplicates interleaved with other indices
    (the last in element order wins)."""
    await directed(dut, model.OP_SCATTER, 12)


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def stalls_lose_nothing(dut):
    """Commands alone under grant stalls, a busy port and a held second input:
    no response lost, results, entries and S unchanged."""
    bench = await new_bench(dut, 13)
    rng = bench.rng
    bench.busy_rate, bench.ready_low_rate = 0.2, 0.3
    layout = Layout(bench, 0, 1)
    for number in range(24):
        bench.grant_rate = rng.choice([0.2, 0.5, 0.9])
        initial = list(bench.mem)
        cmd = add_random(bench, rng, 0, layout, f"stalled {number}",
                         kinds=[DIRECTED_KINDS[number % len(DIRECTED_KINDS)]])
        await bench.run()
        bench.check_command(cmd, alone=True)
        bench.check_pool(initial)
        bench.commands = []
        refresh(bench, rng, layout)
    report(dut, bench, "stalls")


def poison_cases():
    """(opcode, ew16, kind, count, scalar, where) of the upset cases."""
    cases = []
    for ew16 in (0, 1):
        lanes = 4 if ew16 else 8
        for opcode in (model.OP_GATHER, model.OP_SCATTER):
            for where in ("index", "source"):
                cases.append((opcode, ew16, "random", 6 * lanes + 2, 4 * lanes, where))
        cases.append((model.OP_GATHER, ew16, "random", 6 * lanes + 2, 4 * lanes, "tail"))
        cases.append((model.OP_SCATTER, ew16, "duplicates", 6 * lanes, 4 * lanes, "merge"))
        cases.append((model.OP_SCATTER, ew16, "mixed", 6 * lanes, 4 * lanes, "merge"))
    return cases


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def double_bit_upsets(dut):
    """A double-bit upset in an index word, a source word, a gather tail word
    and a scatter merge word: the cut falls on the specified write unit, the
    marker follows the written units, WRITTEN counts them; a single-bit upset
    beside it changes nothing."""
    bench = await new_bench(dut, 14)
    rng = bench.rng
    layout = Layout(bench, 0, 1)
    aborted = 0
    for number, (opcode, ew16, kind, count, scalar, where) in enumerate(poison_cases() * 3):
        lanes = 4 if ew16 else 8
        bench.grant_rate = 1.0 if number < 14 else 0.6
        word, indices = make_command(bench, rng, layout, opcode, ew16, kind, count, scalar)
        fields = model.decode(word)
        nsteps = ceil_div(count, lanes)
        used_source = sorted({fields.vs1_head + v // lanes for v in indices if v < scalar})
        used_dest = sorted({fields.vd_head + v // lanes for v in indices if v < scalar})
        if where == "index":
            target = fields.vs2_head + rng.randrange(ceil_div(count, 4))
        elif where == "source" and opcode == model.OP_GATHER:
            target = rng.choice(used_source)
        elif where == "source":
            target = fields.vs1_head + rng.randrange(nsteps)
        elif where == "tail":
            target = fields.vd_head + nsteps - 1
        else:
            target = rng.choice(used_dest)
        spare = fields.vs1_head + rng.randrange(nsteps)
        name = f"upset {where} {model.OP_NAMES[opcode]} ew{16 if ew16 else 8} {kind} at {target}"
        initial = list(bench.mem)
        cmd = bench.add(0, word, name, poison=[target], indices=indices,
                        corrected=[] if spare == target else [spare])
        await bench.run()
        marker = bench.check_command(cmd)
        bench.check_pool(initial)
        if where != "merge":
            assert marker is not None, f"{name}: the case does not abort (bench error)"
        aborted += marker is not None
        dut._log.info(f"{name}: marker at write unit {marker}, WRITTEN {cmd.written}")
        bench.uncorr.clear()
        bench.corr.clear()
        bench.commands = []
        refresh(bench, rng, layout)
    assert aborted >= 30, f"only {aborted} cases aborted"
    report(dut, bench, "upsets")


def scatter_cut_cases(rng):
    """Scatter upsets at a run boundary: (name, ew16, indices, scalar, poisoned
    operand, register or index word, expected written units). The indices put
    element e - 1 and element e on chosen words, e the first element of the
    poisoned word."""
    cases = []
    for ew16 in (0, 1):
        lanes = 4 if ew16 else 8
        count, scalar = 6 * lanes, 4 * lanes
        for where, same_word, oor_register in (("source", False, False), ("source", True, False),
                                               ("source", False, True), ("index", False, False),
                                               ("index", True, False)):
            indices = [rng.randrange(scalar) for _ in range(count)]
            register = rng.randint(2, 4)
            first = register * lanes if where == "source" else (register * lanes // 4) * 4
            before = indices[first - 1]
            if same_word:
                indices[first] = (before // lanes) * lanes + (before + 1) % lanes
            else:
                indices[first] = ((before // lanes + 1) % (scalar // lanes)) * lanes + rng.randrange(lanes)
            if oor_register:
                for i in range(first, first + lanes):
                    indices[i] = scalar + rng.randrange(100)
            label = (f"{where} word, element {first} on {'the same' if same_word else 'another'} word"
                     f"{', its register all out of range' if oor_register else ''}")
            cases.append((label, ew16, indices, scalar, where, first))
    return cases


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def scatter_cut_at_run_boundary(dut):
    """Where a scatter's abort cut falls when the poisoned word's first element
    starts a new run: a poisoned source word leaves the run that element ends
    written; a poisoned index word poisons the run open there; a poisoned
    source register whose elements are all out of range still aborts."""
    bench = await new_bench(dut, 19)
    rng = bench.rng
    layout = Layout(bench, 0, 1)
    for label, ew16, indices, scalar, where, first in scatter_cut_cases(rng) * 2:
        lanes = 4 if ew16 else 8
        count = len(indices)
        vd, vs1, vs2 = place(bench, layout, model.OP_SCATTER, ew16, count, scalar, ceil_div(count, 4))
        word = gs_word(model.OP_SCATTER, ew16, vd, vs1, vs2, count, scalar, tag=rng.getrandbits(8))
        target = vs1 + first // lanes if where == "source" else vs2 + first // 4
        name = f"scatter ew{16 if ew16 else 8} cut: {label}"
        initial = list(bench.mem)
        cmd = bench.add(0, word, name, poison=[target], indices=indices)
        await bench.run()
        marker = bench.check_command(cmd)
        bench.check_pool(initial)
        assert marker is not None, f"{name}: the case does not abort (bench error)"
        dut._log.info(f"{name}: marker at write unit {marker}, WRITTEN {cmd.written}")
        bench.uncorr.clear()
        bench.commands = []
        refresh(bench, rng, layout)
    report(dut, bench, "scatter cuts")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def slices_resume_exactly(dut):
    """Long commands on several channels with a preload waiting from each
    slice's start: every slice within its budget, progress resumed exactly
    where it stopped, results as the model's."""
    bench = await new_bench(dut, 15)
    rng = bench.rng
    bench.pre_delays = (0,)
    chans = list(range(min(bench.channels, 3)))
    layouts = {chan: Layout(bench, chan, len(chans)) for chan in chans}
    for round_index in range(4):
        bench.grant_rate = (1.0, 0.7, 1.0, 0.5)[round_index]
        initial = list(bench.mem)
        for chan in chans:
            # Long enough for several slices of the cheapest kind (gather
            # int16 on one source word: three slots a register).
            registers = rng.randint(layouts[chan].size // 8, layouts[chan].size // 5)
            add_random(bench, rng, chan, layouts[chan], f"round {round_index} channel {chan}",
                       registers=registers)
        await bench.run()
        split = 0
        for cmd in bench.commands:
            bench.check_command(cmd)
            split += len(cmd.slices) > 1
        bench.check_pool(initial)
        assert split, f"round {round_index}: no command was split across slices"
        bench.commands = []
    assert bench.budget_checked >= 20, f"only {bench.budget_checked} slices checked against the budget"
    dut._log.info(f"{bench.budget_checked} slices against the budget; fullest "
                  f"{bench.most_slots[0]} of {bench.most_slots[1]} slots")
    report(dut, bench, "slices")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def back_to_back_contexts(dut):
    """Slices of different channels with no gap between a done and the next
    start, element-wise slices between them, several commands per channel."""
    bench = await new_bench(dut, 16)
    rng = bench.rng
    bench.switch_gaps = (0,)
    bench.pre_delays = (0, 1)
    bench.foreign_rate, bench.foreign_left = 0.2, 10
    chans = list(range(min(bench.channels, 4)))
    layouts = {chan: Layout(bench, chan, len(chans)) for chan in chans}
    initial = list(bench.mem)
    for number in range(3):
        for chan in chans:
            add_random(bench, rng, chan, layouts[chan], f"channel {chan} command {number}")
    await bench.run(limit=120000)
    gapless = 0
    for cmd in bench.commands:
        bench.check_command(cmd)
        gapless += len(cmd.slices)
    bench.check_pool(initial)
    assert gapless > len(bench.commands), "no command was sliced"
    assert bench.gapless_switches >= 5, (
        f"only {bench.gapless_switches} starts of another channel right after a done")
    dut._log.info(f"{bench.gapless_switches} switches with no gap")
    report(dut, bench, "back to back")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def scheduler_abort_mid_slice(dut):
    """The scheduler drops a running context: nothing more of it is issued,
    every credit taken still gives one entry, the other channels' commands and
    the channel's next command run correctly."""
    bench = await new_bench(dut, 17)
    rng = bench.rng
    chans = list(range(min(bench.channels, 3)))
    layouts = {chan: Layout(bench, chan, len(chans)) for chan in chans}
    drops = 0
    for round_index in range(8):
        bench.grant_rate = rng.choice([1.0, 0.6])
        initial = list(bench.mem)
        victim = None
        for chan in chans:
            cmd = add_random(bench, rng, chan, layouts[chan], f"round {round_index} channel {chan}",
                             registers=rng.randint(8, 16))
            if chan == round_index % len(chans):
                victim = cmd
        after = add_random(bench, rng, victim.chan, layouts[victim.chan],
                           f"round {round_index} after the drop")
        wait = rng.randint(1, 6) if bench.slice < 8 else rng.randint(3, 25)
        for _ in range(4000):
            bench.retire_bookkeeping()
            await bench.step()
            if victim.all_issued or bench.cur is not None and bench.cur["cmd"] is victim and (
                    bench.cycle - bench.cur["start"] >= wait):
                break
        else:
            raise AssertionError("the victim's slice never ran")
        if victim.all_issued:
            # It finished before the drop: nothing to abandon this round.
            await bench.run()
            for cmd in bench.commands:
                bench.check_command(cmd)
            bench.check_pool(initial)
            bench.commands = []
            continue
        drops += 1
        bench.scheduler_abort(victim.chan)
        drop_cycle = bench.cycle
        await bench.run()
        late = [c for c in victim.grant_cycles if c > drop_cycle]
        assert not late, f"round {round_index}: reads of the dropped context granted in {late}"
        late_takes = [bench.takes[t][0] for t in victim.take_ids if bench.takes[t][0] >= drop_cycle]
        assert not late_takes, f"round {round_index}: credits taken after the drop in {late_takes}"
        for cmd in bench.commands:
            bench.check_command(cmd)
        assert after.state == "retired" and not after.abandoned
        bench.check_pool(initial)
        bench.commands = []
    assert drops >= 4, f"only {drops} contexts dropped mid-slice"
    report(dut, bench, "scheduler abort")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def random_mixed(dut):
    """Fixed-seed random mixes over several channels: random grants, a busy
    port, a held second input, element-wise slices, corrected words."""
    bench = await new_bench(dut, 18)
    rng = bench.rng
    chans = list(range(min(bench.channels, 4)))
    layouts = {chan: Layout(bench, chan, len(chans)) for chan in chans}
    for round_index in range(8):
        bench.grant_rate = rng.choice([1.0, 0.7, 0.4])
        bench.busy_rate = rng.choice([0.0, 0.1, 0.3])
        bench.ready_low_rate = rng.choice([0.0, 0.2, 0.5])
        bench.foreign_rate, bench.foreign_left = 0.3, 6
        bench.pre_delays = (0, 1, 3, 8)
        initial = list(bench.mem)
        for chan in chans:
            for number in range(rng.randint(1, 2)):
                region = range(layouts[chan].base, layouts[chan].base + layouts[chan].size)
                add_random(bench, rng, chan, layouts[chan], f"random {round_index}.{number} channel {chan}",
                           corrected=rng.sample(list(region), 3))
        await bench.run(limit=120000)
        for cmd in bench.commands:
            bench.check_command(cmd)
        bench.check_pool(initial)
        bench.commands = []
        bench.corr.clear()
    report(dut, bench, "random")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def window_requests_hold_commits(dut):
    """A pool window stream, each request in the cycle after the previous
    response, over commands that commit write units from words the unit
    already holds (a scatter whose indices alternate between two destination
    words, scatters whose runs hit every lane, gathers from one source word)
    and over random commands on two channels with element-wise slices: no
    credit is taken while a window request stands, so the write queue is
    granted at most its depth in one wait and every window access within its
    depth; the commands still complete, with the model's results."""
    bench = await new_bench(dut, 21)
    rng = bench.rng
    bench.window = True
    layout = Layout(bench, 0, 1)
    count, scalar = 128, 16
    vd, vs1, vs2 = place(bench, layout, model.OP_SCATTER, 0, count, scalar, ceil_div(count, 4))
    alternating = [(i % 2) * 8 + (i // 2) % 8 for i in range(count)]
    cases = [(gs_word(model.OP_SCATTER, 0, vd, vs1, vs2, count, scalar), alternating,
              "scatter int8 alternating between two words")]
    for opcode, ew16, kind in ((model.OP_SCATTER, 1, "identity"), (model.OP_SCATTER, 0, "equal"),
                               (model.OP_GATHER, 0, "equal"), (model.OP_GATHER, 1, "identity")):
        lanes = 4 if ew16 else 8
        word, indices = make_command(bench, rng, layout, opcode, ew16, kind, 12 * lanes, 2 * lanes)
        cases.append((word, indices, f"{model.OP_NAMES[opcode]} int{16 if ew16 else 8} {kind}"))
    for word, indices, name in cases:
        initial = list(bench.mem)
        cmd = bench.add(0, word, name, indices=indices)
        await bench.run()
        bench.check_command(cmd, alone=True)
        bench.check_pool(initial)
        bench.commands = []
        refresh(bench, rng, layout)
    chans = list(range(min(bench.channels, 2)))
    layouts = {chan: Layout(bench, chan, len(chans)) for chan in chans}
    for round_index in range(3):
        bench.foreign_rate, bench.foreign_left = 0.3, 6
        initial = list(bench.mem)
        for chan in chans:
            add_random(bench, rng, chan, layouts[chan], f"window {round_index} channel {chan}")
        await bench.run(limit=120000)
        for cmd in bench.commands:
            bench.check_command(cmd)
        bench.check_pool(initial)
        bench.commands = []
    report(dut, bench, "window requests")
    dut._log.info(f"window accesses {len(bench.win_waits)}, longest wait {max(bench.win_waits)}, "
                  f"most write-queue grants in one wait {bench.win_wq_most}, credits taken "
                  f"between requests {bench.win_gap_takes}")
    # Only the write queue ranks above the window here, and nothing refills it.
    assert bench.win_wq_most <= WQ_DEPTH, (
        f"the write queue was granted {bench.win_wq_most} times in one window wait")
    assert max(bench.win_waits) <= WQ_DEPTH, (
        f"a window request waited {max(bench.win_waits)} cycles")
    assert bench.win_wq_most > 0 and bench.win_gap_takes > 0


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def window_cleared_after_abort(dut):
    """A scatter aborted with runs committed past its marker, then another
    scatter of the same channel onto the same words: its merges read the pool
    (or its own runs), never the aborted command's unwritten words."""
    bench = await new_bench(dut, 20)
    rng = bench.rng
    layout = Layout(bench, 0, 1)
    ahead = 0
    for round_index in range(12):
        ew16 = round_index % 2
        lanes = 4 if ew16 else 8
        count, scalar = 8 * lanes, 2 * lanes
        indices = [rng.randrange(scalar) for _ in range(count)]
        vd, vs1, vs2 = place(bench, layout, model.OP_SCATTER, ew16, count, scalar, ceil_div(count, 4))
        first = gs_word(model.OP_SCATTER, ew16, vd, vs1, vs2, count, scalar)
        second = gs_word(model.OP_SCATTER, ew16, vd, vs1, vs2, count, scalar, tag=1)
        initial = list(bench.mem)
        poisoned = bench.add(0, first, f"aborted scatter {round_index}",
                             poison=[vs1 + rng.randint(4, 7)], indices=indices)
        await bench.run()
        bench.uncorr.clear()
        again = [rng.randrange(scalar) if rng.random() < 0.3 else value for value in indices]
        follow = bench.add(0, second, f"following scatter {round_index}", indices=again)
        await bench.run()
        marker = bench.check_command(poisoned)
        assert marker is not None, "the first scatter did not abort"
        ahead += len(poisoned.entries) - marker - 1
        assert bench.check_command(follow) is None
        bench.check_pool(initial)
        bench.commands = []
        refresh(bench, rng, layout)
    dut._log.info(f"{ahead} entries committed past the markers")
    report(dut, bench, "window after abort")


# ---------------------------------------------------------------------------
# Parity errors in queue entries
# ---------------------------------------------------------------------------
def idx_entry_fields(value, addr_w):
    """(reg_idx, sub) of a stored index entry {parity, idx_ent_t}: poison,
    reg_idx, sub, then the rest (iv_gs_unit's idx_ent_t, MSB first)."""
    payload_w = 29 + 5 * addr_w
    reg_idx = (value >> (payload_w - 1 - addr_w)) & ((1 << addr_w) - 1)
    sub = (value >> (payload_w - 2 - addr_w)) & 1
    return reg_idx, sub


def desc_entry_addr(value, addr_w):
    """Write unit address of a stored descriptor {parity, desc_pay_t}: the
    control half's first field."""
    payload_w = addr_w + 26 + 72
    return (value >> (payload_w - addr_w)) & ((1 << addr_w) - 1)


def stored_slot(fifo, head_reg):
    """Slot of the oldest entry held in a queue's slot array, or None."""
    held = int((fifo.ring_count_q if head_reg else fifo.count_q).value)
    if held == 0:
        return None
    return int(fifo.rd_ptr_q.value)


async def inject_parity(bench, cmd, kind, after, note):
    """Flip one stored bit of a queue entry of `kind` while `cmd` runs, once
    at least `after` cycles passed; `note` gets what was hit."""
    dut, rng = bench.dut, bench.rng
    fifos = {"index": (dut.u_idx_fifo, True), "source": (dut.u_src_fifo, True),
             "response": (dut.u_rsp_fifo, False), "descriptor": (dut.u_desc_fifo, False)}
    while True:
        await FallingEdge(dut.clk_i)
        if cmd.state != "active" or cmd.start_cycle is None or cmd.abort_cycle is not None:
            if cmd.state == "retired":
                return
            continue
        if bench.cycle - cmd.start_cycle < after:
            continue
        if kind == "forward":
            # The newest run's assembled word, once the window holds runs
            # the command's later runs forward from.
            if len(cmd.entries) < 2:
                continue
            handle = dut.fwd_word_q[0]
        else:
            fifo, head_reg = fifos[kind]
            slot = stored_slot(fifo, head_reg)
            if slot is None:
                continue
            handle = fifo.slot_q[slot]
        value = int(handle.value)
        bit = rng.randrange(len(handle))
        handle.value = value ^ (1 << bit)
        note.update(value=value, bit=bit, cycle=bench.cycle)
        return


def check_cut(cmd, clean, marker):
    """Entries of a command aborted at write unit `marker`: the clean
    command's entries before it, the marker, nothing written after it."""
    name = cmd.name
    got = cmd.entries
    keys = ("write", "last", "aborted", "flags", "wr_inc", "chan", "addr", "codeword")
    assert len(got) > marker, f"{name}: {len(got)} entries, no marker at {marker}"
    for number in range(marker):
        want = clean[number]
        have = {key: got[number][key] for key in keys if key in want}
        assert have == {key: want[key] for key in keys if key in want}, (
            f"{name}: entry {number}: got {have}, expected {want}")
    mark = got[marker]
    assert (mark["write"], mark["last"], mark["aborted"], mark["flags"]) == (0, 1, 1, 0), (
        f"{name}: entry {marker} is {mark}, expected the marker")
    for later in got[marker + 1:]:
        assert (later["write"], later["last"], later["flags"]) == (0, 0, 0), (
            f"{name}: entry after the marker is {later}")
    written = sum(e["wr_inc"] for e in clean[:marker] if e["write"])
    assert cmd.written == written, f"{name}: WRITTEN {cmd.written}, expected {written}"
    assert cmd.state == "retired" and cmd.retired_aborted == 1, f"{name}: not retired aborted"


PARITY_CASES = (
    # kind, opcode, ew16, index pattern
    ("index", model.OP_GATHER, 0, "random"),
    ("index", model.OP_SCATTER, 1, "random"),
    ("source", model.OP_SCATTER, 0, "random"),
    ("source", model.OP_SCATTER, 1, "random"),
    ("response", model.OP_GATHER, 1, "identity"),
    ("response", model.OP_GATHER, 0, "identity"),
    ("descriptor", model.OP_GATHER, 0, "random"),
    ("descriptor", model.OP_GATHER, 1, "identity"),
    ("forward", model.OP_SCATTER, 0, "alternate"),
    ("forward", model.OP_SCATTER, 1, "alternate"),
)


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def parity_errors(dut):
    """A bit flipped in a stored entry of each payload kind (index, source,
    response, descriptor, forwarding word) aborts the command with
    GS_PARITY: one abort report, one parity pulse, the marker at the write
    unit that holds the entry (the model's cut for the entry's pool word
    where it has one) and every earlier unit written as without the error."""
    bench = await new_bench(dut, 31)
    rng = bench.rng
    addr_w = (bench.nreg - 1).bit_length()
    layout = Layout(bench, 0, 1)
    # A held second input backs the queues up, so entries wait in the slots.
    bench.ready_low_rate = 0.6
    for repeat in range(2):
        for kind, opcode, ew16, pattern in PARITY_CASES:
            lanes = 4 if ew16 else 8
            count = 12 * lanes
            scalar = 2 * lanes if pattern == "alternate" else count
            count, scalar = fitting_case(bench, rng, layout, opcode, ew16, count, scalar)
            vd, vs1, vs2 = place(bench, layout, opcode, ew16, count, scalar, ceil_div(count, 4))
            if pattern == "alternate":
                # Runs of one element on two words in turn: every run after
                # the first two takes its base from the forwarding window.
                indices = [(i % 2) * lanes + (i // 2) % lanes for i in range(count)]
            elif pattern == "identity":
                indices = list(range(count))
            else:
                indices = [rng.randrange(scalar) for _ in range(count)]
            word = gs_word(opcode, ew16, vd, vs1, vs2, count, scalar, tag=rng.getrandbits(8))
            name = f"parity {kind} {model.OP_NAMES[opcode]} ew{16 if ew16 else 8} {repeat}"
            # Responses wait in the queue only while the assembly is held.
            bench.ready_low_rate = 0.85 if kind == "response" else 0.6
            initial = list(bench.mem)
            pulses_before = bench.parity_pulses
            cmd = bench.add(0, word, name, indices=indices)
            note = {}
            injector = cocotb.start_soon(inject_parity(bench, cmd, kind, rng.randint(1, 6), note))
            await bench.run()
            injector.cancel()
            assert note, f"{name}: no stored entry to hit (bench error)"
            assert cmd.abort_pulses == 1, f"{name}: {cmd.abort_pulses} abort reports"
            assert cmd.abort_code == model.ERR_GS_PARITY, f"{name}: abort code {cmd.abort_code}"
            pulses = bench.parity_pulses - pulses_before
            assert pulses == 1, f"{name}: {pulses} parity pulses"
            word_mask = WORD_MASK
            if kind == "index":
                reg_idx, sub = idx_entry_fields(note["value"], addr_w)
                index_word = reg_idx if ew16 else 2 * reg_idx + sub
                cmd.poisoned = {vs2 + index_word}
                marker = bench.check_command(cmd)
            elif kind in ("source", "response"):
                # The entry's word names its pool word (the words are random).
                data = note["value"] & word_mask
                span = range(vs1, vs1 + (cmd.nsteps if opcode == model.OP_SCATTER
                                         else ceil_div(scalar, lanes)))
                hits = [addr for addr in span if cmd.pool_before[addr] == data]
                assert len(hits) == 1, f"{name}: entry word found at {hits}"
                cmd.poisoned = set(hits)
                marker = bench.check_command(cmd)
            else:
                cmd.poisoned = set()
                clean, _ = cmd.expected_entries()
                if kind == "descriptor":
                    marker = desc_entry_addr(note["value"], addr_w) - vd
                    check_cut(cmd, clean, marker)
                else:
                    marker = next(n for n, e in enumerate(cmd.entries) if e["aborted"])
                    assert marker >= 2, f"{name}: marker {marker} before any forwarded run"
                    check_cut(cmd, clean, marker)
                # The pool holds exactly the units before the marker.
                expected = list(initial)
                for addr, value in cmd.index_words:
                    expected[addr] = value
                for entry in clean[:marker]:
                    if entry["write"]:
                        expected[entry["addr"]] = entry["codeword"] & word_mask
                for addr in range(bench.nreg - 4):
                    assert bench.mem[addr] == expected[addr], f"{name}: pool word {addr}"
            assert marker is not None, f"{name}: no marker"
            dut._log.info(f"{name}: bit {note['bit']} at cycle {note['cycle']}, marker at unit "
                          f"{marker} of {len(cmd.entries)} entries")
            if kind in ("index", "source", "response"):
                bench.check_pool(initial)
            bench.commands = []
            refresh(bench, rng, layout)
    report(dut, bench, "parity errors")
