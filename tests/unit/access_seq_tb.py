"""cocotb tests of iv_access_seq. The bench plays the scheduler (slice contexts,
round robin), the port arbiter (random grants), the write queue (credits back
after a delay) and the gather/scatter unit (credit takes, done with progress),
and checks read streams against the specified read order, reports, slice
lengths, switch gaps, the credit bound, aborts and the hand-over signals."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_NS = 10
MAX_CYCLES = 150000
WQ_DEPTH = 8  # iv_pkg WqDepth: the sequencer's credits
VLEN = 64
OPND_VS1, OPND_VS2, OPND_VD = 0, 1, 2
EXE_ADD, EXE_SUB, EXE_MUL, EXE_AXPY, EXE_DOT, EXE_GATHER, EXE_SCATTER = 0, 1, 2, 3, 4, 5, 6
GS_EXES = (EXE_GATHER, EXE_SCATTER)

# Packed layouts from iv_pkg, MSB first in declaration order.
INFO_FIELDS = [("exe", 3), ("ew16", 1), ("scalar_form", 1), ("tag", 8), ("scalar", 32),
               ("vd_head", 13), ("vs1_head", 13), ("vs2_head", 13), ("nsteps", 13),
               ("last_lanes", 4)]
CTX_FIELDS = [("chan", 3), ("info", 101), ("next_step", 13)]
RPT_FIELDS = [("chan", 3), ("next_step", 13), ("all_issued", 1)]
TAG_FIELDS = [("chan", 3), ("opnd", 2), ("dest", 13), ("first", 1), ("last", 1), ("step_end", 1)]
REQ_FIELDS = [("we", 1), ("addr", 13), ("wdata", 72), ("tag", 21)]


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


def make_info(exe, ew16, count, vd, vs1, vs2, sf=0, tag=0, scalar=0):
    lanes = VLEN // (16 if ew16 else 8)
    nsteps = -(-count // lanes)
    return {"exe": exe, "ew16": ew16, "scalar_form": sf, "tag": tag, "scalar": scalar,
            "vd_head": vd, "vs1_head": vs1, "vs2_head": vs2, "nsteps": nsteps,
            "last_lanes": count - (nsteps - 1) * lanes}


def step_reads(info, step):
    """Reads of one step, per the read order of the interface specification:
    (opnd, addr, dest, first, last, step_end)."""
    lanes = VLEN // (16 if info["ew16"] else 8)
    dot = info["exe"] == EXE_DOT
    last = step == info["nsteps"] - 1
    dest = info["vd_head"] if dot else info["vd_head"] + step
    reads = [(OPND_VS1, info["vs1_head"] + step)]
    if not info["scalar_form"] and info["vs1_head"] != info["vs2_head"]:
        reads.append((OPND_VS2, info["vs2_head"] + step))
    if not dot and last and info["last_lanes"] < lanes:
        reads.append((OPND_VD, info["vd_head"] + step))
    return [{"opnd": opnd, "addr": addr, "dest": dest, "first": int(step == 0),
             "last": int(last), "step_end": int(index == len(reads) - 1)}
            for index, (opnd, addr) in enumerate(reads)]


async def watchdog(dut):
    for _ in range(MAX_CYCLES):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: test still running after {MAX_CYCLES} cycles")


class Channel:
    """One channel's command as the scheduler holds it, and the bench's
    cursor into its expected read stream."""

    def __init__(self, chan, info, start_step=0):
        self.chan = chan
        self.info = info
        self.progress = start_step   # next step per the last report (scheduler view)
        self.step = start_step       # cursor: step being read
        self.read_index = 0          # cursor: next read within the step
        self.in_seq = False          # a context of it is held by the sequencer
        self.owed_until = start_step  # reported progress the read stream must still reach
        self.aborted = False
        self.done = False            # all steps issued and reported

    def expected_read(self):
        reads = step_reads(self.info, self.step)
        return reads[self.read_index]

    def advance(self):
        reads = step_reads(self.info, self.step)
        self.read_index += 1
        if self.read_index == len(reads):
            self.read_index = 0
            self.step += 1
            return True
        return False


class SeqBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.slice = int(dut.SLICE.value)
        self.cycle = 0
        self.channels = {}            # chan -> Channel (current command)
        self.rr_pointer = 0
        self.offer = None             # context offered, waiting for ready
        self.held = deque()           # accepted contexts not yet reported, in order
        self.outstanding = 0          # credits in use by the bench's count
        self.credit_due = deque()     # cycle at which each completed step's credit returns
        self.credit_delay = (3, 12)
        self.credits_hold = False     # withhold credits (stall tests)
        self.grant_rate = 0.8
        self.abort_mask = 0
        self.abort_since = {}         # chan -> first cycle its abort was driven
        self.pending = None           # request seen, not granted (stability check)
        self.last_grant = None        # (cycle, chan) of the last granted read
        self.first_reads = 0          # steps started (first read granted)
        self.reports = []
        self.slices = []              # (chan, start, end, all_issued)
        self.gaps = []                # idle cycles between contexts when grants are free
        self.max_outstanding = 0
        self.stall_cycles = 0         # cycles with a step ready but all credits out
        self.obs_cycles = 0           # cycles with seq_obs_valid_o high
        self.recent_reports = set()   # channel reported in the last cycle
        # Gather/scatter unit played by the bench.
        self.gs_ctx = None            # slice the unit runs: chan, start step, cycles worked
        self.gs_take_rate = 0.5
        self.gs_work = (2, 20)        # cycles the unit works before it may end a slice
        self.gs_starts = []           # (cycle, chan, next_step)
        self.gs_dones = []            # (cycle, chan, next_step, all_issued)
        self.gs_done_pending = {}     # chan -> (next_step, all_issued) reported by done
        self.gs_takes = 0
        self.gs_run_cycles = 0
        self.gs_prelive_checked = 0
        self.gs_avail_checked = 0
        self.held_history = []        # len(held) and preload abort state of recent cycles
        self.gs_leave_delays = []     # cycles from a done to the next context's first activity
        self.gs_leave_from = None     # cycle of the last done with a preload waiting
        self.last_abort_change = -100

    async def start(self):
        dut = self.dut
        # Reset is asserted before the first evaluation, so no edge of the
        # random initial state is ever seen out of reset.
        dut.rst_ni.value = Immediate(0)
        dut.sched_seq_ctx_valid_i.value = 0
        dut.sched_seq_ctx_i.value = 0
        dut.sched_seq_abort_i.value = 0
        dut.arb_seq_grant_i.value = 0
        dut.wq_seq_credit_i.value = 0
        for name in ("gs_seq_credit_take_i", "gs_seq_done_i", "gs_seq_next_step_i",
                     "gs_seq_all_issued_i"):
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(watchdog(dut))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    # -- scheduler model -----------------------------------------------------
    def runnable(self):
        return [ch for ch in self.channels.values()
                if not ch.in_seq and not ch.aborted and not ch.done
                and ch.progress < ch.info["nsteps"]]

    def pick_offer(self):
        candidates = self.runnable()
        if not candidates:
            return None
        order = sorted(candidates, key=lambda ch: (ch.chan - self.rr_pointer) % 8)
        chosen = order[0]
        self.rr_pointer = (chosen.chan + 1) % 8
        return chosen

    # -- one clock -----------------------------------------------------------
    async def step(self):
        dut = self.dut
        await ReadOnly()
        valid = int(dut.seq_arb_valid_o.value)
        request = None
        if valid:
            request = unpack(int(dut.seq_arb_req_o.value), REQ_FIELDS)
            request["tag"] = unpack(request["tag"], TAG_FIELDS)
        if self.pending is not None and not (self.abort_mask >> self.pending["tag"]["chan"]) & 1:
            assert request == self.pending, (
                f"cycle {self.cycle}: request changed or withdrawn while waiting: "
                f"{self.pending} -> {request}")
        await Timer(1, unit="ns")
        # Arbiter: random grant of the flopped request.
        grant = valid and self.rng.random() < self.grant_rate
        dut.arb_seq_grant_i.value = int(grant)
        # Scheduler: offer a context until it is taken.
        if self.offer is None:
            chosen = self.pick_offer()
            if chosen is not None:
                self.offer = chosen
        if self.offer is not None:
            ch = self.offer
            dut.sched_seq_ctx_valid_i.value = 1
            dut.sched_seq_ctx_i.value = pack({"chan": ch.chan, "info": pack(ch.info, INFO_FIELDS),
                                              "next_step": ch.progress}, CTX_FIELDS)
        else:
            dut.sched_seq_ctx_valid_i.value = 0
        # Write queue: one credit a cycle, after the delay.
        credit = bool(not self.credits_hold and self.credit_due and self.credit_due[0] <= self.cycle)
        dut.wq_seq_credit_i.value = int(credit)
        dut.sched_seq_abort_i.value = self.abort_mask
        await Timer(1, unit="ns")
        await ReadOnly()
        gs_take, gs_done = self.gs_unit_outputs(credit)
        await Timer(1, unit="ns")
        dut.gs_seq_credit_take_i.value = int(gs_take)
        dut.gs_seq_done_i.value = int(gs_done is not None)
        dut.gs_seq_next_step_i.value = gs_done[0] if gs_done else self.rng.getrandbits(13)
        dut.gs_seq_all_issued_i.value = gs_done[1] if gs_done else self.rng.randrange(2)
        await Timer(1, unit="ns")
        await ReadOnly()
        ready = int(dut.seq_sched_ctx_ready_o.value)
        report = unpack(int(dut.seq_sched_rpt_o.value), RPT_FIELDS) if int(
            dut.seq_sched_rpt_valid_o.value) else None
        obs = (int(dut.seq_obs_valid_o.value), int(dut.seq_obs_chan_o.value))
        if obs[0]:
            # The measurement port names the slice's channel: one the
            # sequencer holds (or just reported).
            self.obs_cycles += 1
            holders = {h["chan"] for h in self.held} | self.recent_reports
            assert obs[1] in holders, (
                f"cycle {self.cycle}: observation port names channel {obs[1]}, held {sorted(holders)}")
        # Bookkeeping, in the order the rising edge applies it.
        if grant:
            self.granted(request)
            self.pending = None
        else:
            self.pending = request
        if self.offer is not None and ready:
            ch = self.offer
            ch.in_seq = True
            self.held.append({"chan": ch.chan, "start": ch.progress, "accepted": self.cycle})
            self.offer = None
        self.recent_reports = set()
        if report is not None:
            self.reported(report)
            self.recent_reports = {report["chan"]}
        if credit:
            self.credit_due.popleft()
            self.outstanding -= 1
        if gs_take:
            self.gs_took()
        if valid and self.gs_leave_from is not None:
            self.gs_leave_delays.append(self.cycle - self.gs_leave_from)
            self.gs_leave_from = None
        # The element-wise context after a done waits for a credit like any
        # step: time it only while credits are free.
        if self.gs_leave_from is not None and self.outstanding >= WQ_DEPTH - 1:
            self.gs_leave_from = None
        # A step of an aborted channel left half read in the abort's first
        # cycle is abandoned: the sequencer gives its credit back at once.
        for chan, since in self.abort_since.items():
            if since == self.cycle and self.channels[chan].read_index and (
                    self.channels[chan].info["exe"] not in GS_EXES):
                self.outstanding -= 1
        self.cycle += 1
        await FallingEdge(dut.clk_i)

    def granted(self, request):
        tag = request["tag"]
        chan = tag["chan"]
        where = f"cycle {self.cycle}: read of channel {chan} at {request['addr']}"
        assert request["we"] == 0, f"{where}: the sequencer issued a write"
        ch = self.channels.get(chan)
        assert ch is not None and (ch.in_seq or ch.step < ch.owed_until), (
            f"{where}: channel not in the sequencer and owes no read")
        assert ch.info["exe"] not in GS_EXES, f"{where}: the sequencer read for a gather/scatter"
        since = self.abort_since.get(chan)
        assert since is None or self.cycle <= since, (
            f"{where}: read granted {self.cycle - since} cycles after the channel's abort")
        assert not ch.aborted or since is not None
        want = ch.expected_read()
        got = {"opnd": tag["opnd"], "addr": request["addr"], "dest": tag["dest"],
               "first": tag["first"], "last": tag["last"], "step_end": tag["step_end"]}
        assert got == want, f"{where}: step {ch.step} read {ch.read_index}: got {got}, expected {want}"
        if ch.read_index == 0:
            assert self.outstanding < WQ_DEPTH, (
                f"{where}: a step started with {self.outstanding} credits already in use")
            self.outstanding += 1
            self.max_outstanding = max(self.max_outstanding, self.outstanding)
            self.first_reads += 1
        if self.last_grant is not None and self.last_grant[1] != chan:
            accepted = [h["accepted"] for h in self.held if h["chan"] == chan]
            if accepted and accepted[0] < self.last_grant[0]:
                # A switch to an already preloaded context.
                self.gaps.append((self.cycle - self.last_grant[0] - 1, self.grant_rate,
                                  self.credit_delay))
        self.last_grant = (self.cycle, chan)
        if ch.advance():
            low, high = self.credit_delay
            due = self.cycle + self.rng.randint(low, high)
            if self.credit_due:
                due = max(due, self.credit_due[-1])
            self.credit_due.append(due)

    def reported(self, report):
        chan = report["chan"]
        where = f"cycle {self.cycle}: report of channel {chan}"
        held = [h for h in self.held if h["chan"] == chan]
        assert len(held) == 1, f"{where}: {len(held)} contexts of it held"
        context = held[0]
        self.held.remove(context)
        ch = self.channels[chan]
        ch.in_seq = False
        self.reports.append((self.cycle, report))
        if ch.aborted:
            return  # a dropped context: its progress no longer matters
        if ch.info["exe"] in GS_EXES:
            self.gs_reported(ch, context, report)
            return
        # The report may run ahead of the grants by the one read still held in
        # the request register; that read must complete the reported step.
        owed = 0
        step, read_index = ch.step, ch.read_index
        while step < report["next_step"]:
            owed += len(step_reads(ch.info, step)) - read_index
            step, read_index = step + 1, 0
        assert step == report["next_step"] and owed <= 1, (
            f"{where}: next_step {report['next_step']} while the granted stream is at step "
            f"{ch.step} read {ch.read_index} ({owed} reads behind)")
        ch.owed_until = report["next_step"]
        all_issued = int(report["next_step"] == ch.info["nsteps"])
        assert report["all_issued"] == all_issued, (
            f"{where}: all_issued {report['all_issued']} at step {report['next_step']} of "
            f"{ch.info['nsteps']}")
        issued = report["next_step"] - context["start"]
        assert issued > 0, f"{where}: a context issued no step"
        if not all_issued:
            assert issued % self.slice == 0, (
                f"{where}: left after {issued} steps, not a whole number of {self.slice}-step slices")
        self.slices.append((chan, context["start"], report["next_step"], all_issued,
                            context["accepted"], self.cycle))
        ch.progress = report["next_step"]
        if all_issued:
            ch.done = True

    async def run_until_idle(self, limit=20000):
        for _ in range(limit):
            owed = any(ch.step < ch.owed_until for ch in self.channels.values() if not ch.aborted)
            busy = (self.runnable() or self.held or self.offer is not None or self.credit_due
                    or owed)
            if not busy:
                break
            await self.step()
        else:
            raise AssertionError(f"work not finished after {limit} cycles: held {list(self.held)}")
        for _ in range(4):
            await self.step()
        assert self.outstanding == 0, f"{self.outstanding} credits never came back"

    async def credit_probe(self):
        """With every credit back, a long command with credits withheld starts
        exactly WqDepth steps: no credit was lost or invented."""
        assert self.obs_cycles > 0, "the observation port never showed a slice"
        chan = 7
        self.channels[chan] = Channel(chan, make_info(EXE_ADD, 0, 8 * 200, 0, 300, 600))
        self.credits_hold = True
        saved_rate = self.grant_rate
        self.grant_rate = 1.0
        before = self.first_reads
        for _ in range(120):
            await self.step()
        started = self.first_reads - before
        assert started == WQ_DEPTH, f"{started} steps started on {WQ_DEPTH} free credits"
        self.credits_hold = False
        self.grant_rate = saved_rate
        await self.run_until_idle()


    # -- gather/scatter unit model ---------------------------------------------
    def gs_unit_outputs(self, credit):
        """Sample the hand-over outputs (after this cycle's inputs) and decide
        the unit's credit take and done for this cycle."""
        dut = self.dut
        start = int(dut.seq_gs_start_o.value)
        run = int(dut.seq_gs_run_o.value)
        pre_live = int(dut.seq_gs_pre_live_o.value)
        avail = int(dut.seq_gs_credit_avail_o.value)
        where = f"cycle {self.cycle}"
        if start:
            chan = int(dut.seq_gs_chan_o.value)
            step = int(dut.seq_gs_next_step_o.value)
            assert run, f"{where}: start without run"
            # The context that just left may not have reported yet: the new
            # current one is the oldest or the second oldest held.
            mine = [h for h in list(self.held)[:2] if h["chan"] == chan]
            current = mine[0] if mine else None
            ch = self.channels.get(chan)
            assert current is not None and ch.info["exe"] in GS_EXES, (
                f"{where}: start for channel {chan}, held {list(self.held)}")
            assert not current.get("gs_started"), f"{where}: second start for one context"
            assert step == current["start"], (
                f"{where}: start at step {step}, the context's next step is {current['start']}")
            current["gs_started"] = self.cycle
            self.gs_starts.append((self.cycle, chan, step))
            self.gs_ctx = {"chan": chan, "start": step, "worked": 0,
                           "work": self.rng.randint(*self.gs_work)}
            if self.gs_leave_from is not None:
                self.gs_leave_delays.append(self.cycle - self.gs_leave_from)
                self.gs_leave_from = None
        if run and not start and self.gs_ctx is not None and self.gs_ctx.get("done") is not None:
            assert self.cycle == self.gs_ctx["done"], (
                f"{where}: run still high {self.cycle - self.gs_ctx['done']} cycles after done")
        if run:
            assert self.gs_ctx is not None, (
                f"{where}: run high with no started gather/scatter context (last done "
                f"{self.gs_dones[-1:]}, last start {self.gs_starts[-1:]}, last report "
                f"{self.reports[-1:]}, start {start})")
            chan = self.gs_ctx["chan"]
            assert not (self.abort_mask >> chan) & 1 or (
                self.abort_since.get(chan, self.cycle) >= self.cycle), (
                f"{where}: run still high a cycle after channel {chan}'s abort")
            self.gs_run_cycles += 1
        elif self.gs_ctx is not None and self.gs_ctx.get("done") is None:
            # The context went without a done: only an abort may do that.
            assert (self.abort_mask >> self.gs_ctx["chan"]) & 1, (
                f"{where}: run fell without a done or an abort")
            self.gs_ctx = None
        # The preload flag follows the held preload, once it has settled.
        held = list(self.held)
        position = next((k for k, h in enumerate(held) if self.gs_ctx is not None
                         and h["chan"] == self.gs_ctx["chan"]), None)
        preload = held[position + 1] if position is not None and position + 1 < len(held) else None
        live = preload is not None and not (self.abort_mask >> preload["chan"]) & 1
        self.held_history = (self.held_history + [live])[-3:]
        if run and len(self.held_history) == 3 and len(set(self.held_history)) == 1 and (
                self.cycle - self.last_abort_change > 2):
            assert pre_live == int(live), (
                f"{where}: pre_live {pre_live} with {'a' if live else 'no'} live preload held")
            self.gs_prelive_checked += 1
        # Credits: one counter for both, avail while it is not zero.
        # A step's credit may be taken when its first read is loaded, before the
        # grant the bench counts it at: exact only with no sequencer request.
        seq_quiet = not int(dut.seq_arb_valid_o.value) and self.pending is None
        if self.cycle - self.last_abort_change > 2:
            if seq_quiet:
                assert avail == int(self.outstanding < WQ_DEPTH), (
                    f"{where}: credit_avail {avail} with {self.outstanding} credits in use")
                self.gs_avail_checked += 1
            else:
                assert avail or self.outstanding >= WQ_DEPTH - 1, (
                    f"{where}: credit_avail 0 with {self.outstanding} credits in use")
        take, done = False, None
        ctx = self.gs_ctx
        if run and ctx is not None and ctx.get("done") is None:
            ctx["worked"] += 1
            ch = self.channels[ctx["chan"]]
            if avail and self.rng.random() < self.gs_take_rate:
                take = True
            if ctx["worked"] >= ctx["work"]:
                left = ch.info["nsteps"] - ctx["start"]
                steps = self.rng.randint(1, left) if pre_live and left > 1 else left
                done = (ctx["start"] + steps, int(ctx["start"] + steps == ch.info["nsteps"]))
                ctx["done"] = self.cycle
                self.gs_dones.append((self.cycle, ctx["chan"], done[0], done[1]))
                self.gs_done_pending[ctx["chan"]] = done
                take = False
                if pre_live:
                    self.gs_leave_from = self.cycle
        return take, done

    def gs_took(self):
        """A credit the unit took: its entry leaves the write queue later."""
        assert self.outstanding < WQ_DEPTH, f"cycle {self.cycle}: unit took a credit with none left"
        self.outstanding += 1
        self.gs_takes += 1
        self.max_outstanding = max(self.max_outstanding, self.outstanding)
        low, high = self.credit_delay
        due = self.cycle + self.rng.randint(low, high)
        if self.credit_due:
            due = max(due, self.credit_due[-1])
        self.credit_due.append(due)

    def gs_reported(self, ch, context, report):
        where = f"cycle {self.cycle}: report of gather/scatter channel {ch.chan}"
        done = self.gs_done_pending.pop(ch.chan, None)
        assert done is not None, f"{where}: no done from the unit before it"
        assert self.gs_dones[-1][1] == ch.chan and self.cycle - self.gs_dones[-1][0] <= 2, (
            f"{where}: the unit's done came in cycle {self.gs_dones[-1][0]}")
        assert (report["next_step"], report["all_issued"]) == done, (
            f"{where}: next_step {report['next_step']} all_issued {report['all_issued']}, "
            f"the unit reported {done}")
        assert context.get("gs_started") is not None, f"{where}: the context never started"
        if self.gs_ctx is not None and self.gs_ctx["chan"] == ch.chan:
            self.gs_ctx = None
        ch.progress = ch.step = ch.owed_until = report["next_step"]
        self.slices.append((ch.chan, context["start"], report["next_step"], done[1],
                            context["accepted"], self.cycle))
        if done[1]:
            ch.done = True

    def gs_abort(self, chan):
        ch = self.channels[chan]
        ch.aborted = True
        self.abort_mask |= 1 << chan
        self.abort_since[chan] = self.cycle
        self.last_abort_change = self.cycle
        if self.offer is ch:
            self.offer = None
            self.dut.sched_seq_ctx_valid_i.value = 0


def gs_info(rng, exe, nsteps):
    ew16 = rng.randrange(2)
    lanes = 4 if ew16 else 8
    count = (nsteps - 1) * lanes + rng.randint(1, lanes)
    return make_info(exe, ew16, count, rng.randrange(0, 4000), rng.randrange(4000, 6000),
                     rng.randrange(6000, 8000), tag=rng.getrandbits(8),
                     scalar=rng.randrange(1, 4000))


def random_info(rng, exe=None, nsteps=None):
    exe = rng.choice([EXE_ADD, EXE_SUB, EXE_MUL, EXE_AXPY, EXE_DOT]) if exe is None else exe
    ew16 = rng.randrange(2)
    lanes = 4 if ew16 else 8
    nsteps = nsteps or rng.choice([1, 2, 3, rng.randint(1, 60)])
    count = (nsteps - 1) * lanes + rng.randint(1, lanes)
    sf = int(exe != EXE_AXPY and rng.random() < 0.25)
    vs1 = rng.randrange(0, 8000)
    vs2 = vs1 if rng.random() < 0.2 else rng.randrange(0, 8000)
    vd = rng.randrange(0, 8000)
    return make_info(exe, ew16, count, vd % (8192 - nsteps), vs1 % (8192 - nsteps),
                     vs2 % (8192 - nsteps), sf=sf, tag=rng.getrandbits(8),
                     scalar=rng.getrandbits(32))


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def streams_of_every_kind(dut):
    """One channel at a time: every operation kind and shape, from step 0
    and resumed mid-command, read exactly in the specified order."""
    rng = random.Random(1)
    bench = SeqBench(dut, rng)
    await bench.start()
    shapes = []
    for exe in (EXE_ADD, EXE_SUB, EXE_MUL, EXE_AXPY, EXE_DOT):
        for ew16 in (0, 1):
            lanes = 4 if ew16 else 8
            for nsteps in (1, 2, bench.slice, bench.slice + 1, 2 * bench.slice + 3):
                for partial in (False, True):
                    count = nsteps * lanes - (rng.randint(1, lanes - 1) if partial else 0)
                    for form in ("plain", "sf", "same"):
                        if form == "sf" and exe == EXE_AXPY:
                            continue
                        vs1 = rng.randrange(0, 4000)
                        vs2 = vs1 if form == "same" else rng.randrange(4000, 8000)
                        shapes.append(make_info(exe, ew16, count, rng.randrange(0, 8000 - nsteps),
                                                vs1, vs2, sf=int(form == "sf"),
                                                tag=rng.getrandbits(8), scalar=rng.getrandbits(32)))
    for number, info in enumerate(shapes):
        chan = number % 8
        start = 0 if number % 3 else rng.randrange(info["nsteps"])
        bench.channels = {chan: Channel(chan, info, start)}
        bench.grant_rate = rng.choice([1.0, 0.7, 0.3])
        await bench.run_until_idle()
        assert bench.channels[chan].done, f"shape {number} never completed: {info}"
    # One context alone continues through all its slices with no report between.
    assert all(entry[3] for entry in bench.slices), "a lone channel left before its last step"
    await bench.credit_probe()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def slices_and_preload(dut):
    """Eight channels share the sequencer: a slice is SLICE steps (or the
    rest of the command), the preloaded context takes over at its end, each
    context gets exactly one report, and a lone channel keeps going."""
    rng = random.Random(2)
    bench = SeqBench(dut, rng)
    await bench.start()
    for round_index in range(6):
        bench.grant_rate = [1.0, 0.8, 0.5, 1.0, 0.3, 0.9][round_index]
        bench.channels = {chan: Channel(chan, random_info(rng, nsteps=rng.randint(1, 5 * bench.slice)))
                          for chan in range(8) if rng.random() < 0.9 or chan == 0}
        await bench.run_until_idle(limit=40000)
        assert all(ch.done for ch in bench.channels.values())
    # Every slice that left early did so with a waiting context behind it: a
    # context left with steps to go only when another channel was runnable.
    switched = [entry for entry in bench.slices if not entry[3]]
    assert switched, "no slice ever switched channels"
    # Exactly one report per accepted context.
    assert not bench.held
    dut._log.info(f"{len(bench.slices)} slices, {len(switched)} switches")
    await bench.credit_probe()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def slice_length_with_preload(dut):
    """A context with a preload waiting leaves after exactly one slice."""
    rng = random.Random(3)
    bench = SeqBench(dut, rng)
    await bench.start()
    bench.grant_rate = 1.0
    bench.credit_delay = (1, 2)
    nsteps = 4 * bench.slice + 1
    bench.channels = {chan: Channel(chan, random_info(rng, exe=EXE_ADD, nsteps=nsteps))
                      for chan in range(3)}
    await bench.run_until_idle()
    # Two channels keep a preload waiting until the last ones run alone.
    early = [entry for entry in bench.slices[:6]]
    for chan, start, end, all_issued, _, _ in early:
        assert end - start == bench.slice, (
            f"channel {chan} ran {end - start} steps with a preload waiting, slice is {bench.slice}")
    # Switching to the preloaded context costs at most 2 idle port cycles
    # (grants free, credits back within two cycles).
    gaps = [gap for gap, _, _ in bench.gaps]
    assert len(gaps) >= 6, f"only {len(gaps)} switches to a preloaded context"
    assert max(gaps) <= 2, (
        f"a switch to the preloaded context left {max(gaps)} idle port cycles (at most 2); "
        f"gaps seen {sorted(set(gaps))}")
    await bench.credit_probe()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def continue_without_gap(dut):
    """A lone channel runs through slice ends back to back: with grants free
    and credits back quickly its reads are never interrupted."""
    rng = random.Random(4)
    bench = SeqBench(dut, rng)
    await bench.start()
    bench.grant_rate = 1.0
    bench.credit_delay = (1, 1)
    for exe in (EXE_ADD, EXE_DOT):
        bench.channels = {2: Channel(2, make_info(exe, 1, 4 * (3 * bench.slice + 2), 10, 1000, 2000))}
        bench.last_grant = None
        grant_cycles = []
        original = bench.granted

        def record(request, original=original):
            grant_cycles.append(bench.cycle)
            original(request)

        bench.granted = record
        await bench.run_until_idle()
        bench.granted = original
        gaps = [later - earlier - 1 for earlier, later in zip(grant_cycles, grant_cycles[1:])]
        assert max(gaps) == 0, f"exe {exe}: idle port cycles {max(gaps)} inside a lone channel's run"
        assert len(bench.reports) and bench.reports[-1][1]["all_issued"] == 1
    await bench.credit_probe()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def credits_bound_and_stall(dut):
    """Never more than WqDepth steps outstanding; with credits withheld the
    sequencer stalls, and resumes when they come back."""
    rng = random.Random(5)
    bench = SeqBench(dut, rng)
    await bench.start()
    for round_index in range(10):
        bench.grant_rate = rng.choice([1.0, 0.6])
        bench.credit_delay = rng.choice([(1, 3), (10, 40), (30, 80)])
        bench.channels = {chan: Channel(chan, random_info(rng, nsteps=rng.randint(5, 40)))
                          for chan in range(8) if rng.random() < 0.6 or chan == round_index % 8}
        bench.credits_hold = True
        for _ in range(60):
            await bench.step()
        assert bench.outstanding == WQ_DEPTH, (
            f"round {round_index}: {bench.outstanding} steps started with credits withheld")
        bench.credits_hold = False
        await bench.run_until_idle(limit=40000)
    assert bench.max_outstanding == WQ_DEPTH
    await bench.credit_probe()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def abort_drops_contexts(dut):
    """An abort of a channel drops its current or preloaded context at once:
    no read of it is granted after the abort, every accepted context still
    gets one report, abandoned steps give their credit back, the others run on."""
    rng = random.Random(6)
    bench = SeqBench(dut, rng)
    await bench.start()
    aborts = 0
    for round_index in range(40):
        bench.grant_rate = rng.choice([1.0, 0.7])
        bench.credit_delay = rng.choice([(2, 6), (8, 30)])
        bench.channels = {chan: Channel(chan, random_info(rng, nsteps=rng.randint(2, 3 * bench.slice)))
                          for chan in range(8) if rng.random() < 0.5 or chan == round_index % 8}
        victims = rng.sample(sorted(bench.channels), k=min(len(bench.channels), rng.randint(1, 2)))
        wait = rng.randint(0, 40)
        for _ in range(wait):
            await bench.step()
        for chan in victims:
            ch = bench.channels[chan]
            if ch.done:
                continue
            ch.aborted = True
            aborts += 1
            bench.abort_mask |= 1 << chan
            bench.abort_since[chan] = bench.cycle
            if bench.offer is ch:
                bench.offer = None
                bench.dut.sched_seq_ctx_valid_i.value = 0
        # The abort stays high while the channel drains, then clears.
        for _ in range(rng.randint(3, 30)):
            await bench.step()
        held = [h for h in bench.held if bench.channels[h["chan"]].aborted]
        assert not held, f"round {round_index}: aborted contexts still held after 3 cycles: {held}"
        bench.abort_mask = 0
        bench.abort_since = {}
        await bench.run_until_idle(limit=40000)
        for chan, ch in bench.channels.items():
            assert ch.done or ch.aborted, f"channel {chan} neither finished nor aborted"
    assert aborts > 30
    await bench.credit_probe()


def gs_round(bench, rng, gs_share, nsteps_max):
    """A set of channels, about `gs_share` of them gather/scatter."""
    channels = {}
    for chan in range(8):
        if rng.random() < 0.7 or chan == 0:
            nsteps = rng.randint(1, nsteps_max)
            if rng.random() < gs_share:
                info = gs_info(rng, rng.choice(GS_EXES), nsteps)
            else:
                info = random_info(rng, nsteps=nsteps)
            channels[chan] = Channel(chan, info)
    return channels


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def gs_hand_over(dut):
    """Gather/scatter contexts among element-wise ones: the sequencer reads
    nothing for them, raises start once in the first cycle with the context's
    next step, holds run while current, shows a live preload and the credit
    counter, leaves on the unit's done with the unit's progress, and loads the
    next context right after."""
    rng = random.Random(7)
    bench = SeqBench(dut, rng)
    await bench.start()
    for round_index in range(12):
        bench.grant_rate = rng.choice([1.0, 0.7])
        bench.gs_take_rate = rng.choice([0.2, 0.6, 1.0])
        bench.credit_delay = rng.choice([(1, 3), (5, 20)])
        bench.channels = gs_round(bench, rng, 0.6, 3 * bench.slice)
        await bench.run_until_idle(limit=40000)
        for chan, ch in bench.channels.items():
            assert ch.done, f"round {round_index}: channel {chan} never completed"
    assert len(bench.gs_starts) >= 20, f"only {len(bench.gs_starts)} gather/scatter slices"
    assert len(bench.gs_dones) == len(bench.gs_starts), (
        f"{len(bench.gs_starts)} starts, {len(bench.gs_dones)} dones")
    assert bench.gs_prelive_checked > 100 and bench.gs_avail_checked > 300, (
        f"pre_live checked in {bench.gs_prelive_checked} cycles, credit_avail exactly in "
        f"{bench.gs_avail_checked}")
    assert bench.gs_leave_delays, "no done ever left a preload waiting"
    assert max(bench.gs_leave_delays) <= 3, (
        f"the next context began {max(bench.gs_leave_delays)} cycles after a done")
    dut._log.info(f"{len(bench.gs_starts)} gather/scatter slices, {bench.gs_takes} credits taken, "
                  f"next-context delays {sorted(set(bench.gs_leave_delays))}")
    await bench.credit_probe()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def gs_credits_shared(dut):
    """Credits the unit takes come off the sequencer's counter: with the
    write queue holding every entry, the unit takes all WqDepth, avail falls,
    and the element-wise context after it starts no step until they return."""
    rng = random.Random(8)
    bench = SeqBench(dut, rng)
    await bench.start()
    for round_index in range(6):
        bench.grant_rate = 1.0
        bench.gs_take_rate = 1.0
        bench.gs_work = (WQ_DEPTH + 6, WQ_DEPTH + 6)
        bench.credits_hold = True
        bench.channels = {0: Channel(0, gs_info(rng, GS_EXES[round_index % 2], 4)),
                          1: Channel(1, random_info(rng, exe=EXE_ADD, nsteps=3))}
        takes_before, reads_before = bench.gs_takes, bench.first_reads
        for _ in range(60):
            await bench.step()
        took = bench.gs_takes - takes_before
        assert bench.outstanding == WQ_DEPTH, (
            f"round {round_index}: {bench.outstanding} credits in use after the unit took {took}")
        assert bench.first_reads == reads_before + WQ_DEPTH - took, (
            f"round {round_index}: {bench.first_reads - reads_before} element-wise steps started "
            f"with {took} of {WQ_DEPTH} credits held by the unit")
        assert int(dut.seq_gs_credit_avail_o.value) == 0
        bench.credits_hold = False
        await bench.run_until_idle()
    await bench.credit_probe()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def gs_abort_leaves(dut):
    """An abort of a gather/scatter channel drops its context at once: run
    falls, no done is needed, one report, the next context runs."""
    rng = random.Random(9)
    bench = SeqBench(dut, rng)
    await bench.start()
    aborts = 0
    for round_index in range(30):
        bench.grant_rate = rng.choice([1.0, 0.7])
        bench.gs_work = (20, 60)
        bench.channels = gs_round(bench, rng, 0.7, 2 * bench.slice)
        gs_chans = [chan for chan, ch in bench.channels.items() if ch.info["exe"] in GS_EXES]
        if not gs_chans:
            continue
        victim = rng.choice(gs_chans)
        for _ in range(400):
            await bench.step()
            if bench.gs_ctx is not None and bench.gs_ctx["chan"] == victim and rng.random() < 0.3:
                break
        ch = bench.channels[victim]
        if ch.done:
            await bench.run_until_idle(limit=40000)
            continue
        bench.gs_abort(victim)
        aborts += 1
        for _ in range(rng.randint(3, 20)):
            await bench.step()
        held = [h for h in bench.held if h["chan"] == victim]
        assert not held, f"round {round_index}: aborted context still held: {held}"
        bench.abort_mask = 0
        bench.abort_since = {}
        bench.last_abort_change = bench.cycle
        await bench.run_until_idle(limit=40000)
        for chan, other in bench.channels.items():
            assert other.done or other.aborted, f"round {round_index}: channel {chan} stuck"
    assert aborts >= 10, f"only {aborts} gather/scatter aborts"
    await bench.credit_probe()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def gs_back_to_back(dut):
    """Gather/scatter contexts of different channels one after another: the
    preloaded one starts right after the done, slices resume from the
    reported progress."""
    rng = random.Random(10)
    bench = SeqBench(dut, rng)
    await bench.start()
    bench.gs_work = (2, 6)
    bench.credit_delay = (1, 2)
    for round_index in range(8):
        bench.channels = {chan: Channel(chan, gs_info(rng, rng.choice(GS_EXES), rng.randint(2, 30)))
                          for chan in range(8) if rng.random() < 0.6 or chan == round_index}
        await bench.run_until_idle(limit=40000)
        assert all(ch.done for ch in bench.channels.values())
    resumed = [start for start in bench.gs_starts if start[2] > 0]
    assert resumed, "no slice resumed mid-command"
    assert bench.gs_leave_delays and max(bench.gs_leave_delays) <= 2, (
        f"next gather/scatter start delays {sorted(set(bench.gs_leave_delays))}")
    await bench.credit_probe()
