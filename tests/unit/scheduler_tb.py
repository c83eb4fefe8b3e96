"""cocotb tests of iv_scheduler beside the real iv_group_checker, with
behavioural FIFOs, sequencer, datapath and write queue. Every verdict is
compared with the model's check() on the FIFO head, the active commands and
the reservations older than the candidate's (a head answered WAIT keeps its
ranges reserved, aged from its first WAIT); starts and slices are checked for
round-robin fairness; status, events and FIFO pops against the bench's
channel model. The write queue model carries each entry's WRITTEN increment
and sticky flags; aborts come from the datapath or the gather/scatter unit,
both in one cycle for two channels. The FIFO model drives the level and
the push beside the head, and a pop with entries behind hides the head for a
refill of five or more cycles, as the command store does; STATE is compared
in every cycle. Plusarg stimulus_seed offsets every
test's seed; plusarg cross_source=1 lets either abort source name any
command and element-wise entries carry flags too (the scheduler treats its
two abort inputs and every entry's flags alike), cross_source=0 keeps to
the integrated design (the lane datapath aborts element-wise commands, the
gather/scatter unit its own; flags come from gather and scatter entries)."""
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from model import iv_model as model  # noqa: E402

CLOCK_NS = 10
MAX_CYCLES = 120000
VLEN = 64
WQ_DEPTH = 8
FIFO_DEPTH = 4
LEVEL_BITS = 4
REFILL_CYCLES = (5, 9)  # a pop with entries behind: the next head is valid after this
EVENT_WINDOW = 2  # an event answers within two cycles (the spec's status budget)

VERDICT = {0: "wait", 1: "start", 2: "reject"}
EXE = {model.OP_ADD: 0, model.OP_SUB: 1, model.OP_MUL: 2, model.OP_AXPY: 3,
       model.OP_DOT: 4, model.OP_GATHER: 5, model.OP_SCATTER: 6}
CH_IDLE, CH_WAITING, CH_ACTIVE, CH_ABORTING, CH_HALTED = range(5)
STATE_NAMES = ["IDLE", "WAITING", "ACTIVE", "ABORTING", "HALTED"]

# Packed layouts from iv_pkg, MSB first in declaration order.
INFO_FIELDS = [("exe", 3), ("ew16", 1), ("scalar_form", 1), ("tag", 8), ("scalar", 32),
               ("vd_head", 13), ("vs1_head", 13), ("vs2_head", 13), ("nsteps", 13),
               ("last_lanes", 4)]
INFO_BITS = 101
CTX_FIELDS = [("chan", 3), ("info", INFO_BITS), ("next_step", 13)]
RPT_FIELDS = [("chan", 3), ("next_step", 13), ("all_issued", 1)]
STATUS_FIELDS = [("state", 3), ("err_code", 4), ("err_tag", 8), ("err_written", 13),
                 ("tag", 8), ("next_step", 13), ("written", 13), ("flags", 2)]
STATUS_BITS = 64
CMD_BITS = 128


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


def slice_of(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def expected_info(word):
    c = model.decode(word)
    lanes = VLEN // c.ew
    nsteps = -(-c.count // lanes)
    info = {"exe": EXE.get(c.opcode, 0), "ew16": c.ew16, "scalar_form": c.sf, "tag": c.tag,
            "scalar": c.scalar, "vd_head": c.vd_head, "vs1_head": c.vs1_head,
            "vs2_head": c.vs2_head, "nsteps": nsteps,
            "last_lanes": c.count - (nsteps - 1) * lanes if c.count else 0}
    return info


def stimulus_seed_plusarg():
    """Offset of every test's seed; a run that does not give it cannot be
    repeated."""
    value = cocotb.plusargs.get("stimulus_seed")
    if value is None or not str(value).isdigit():
        raise AssertionError(f"plusarg +stimulus_seed=<n> missing or malformed: {value!r}")
    return int(value)


def cross_source_plusarg():
    """Whether aborts and flags come from either source for any command; a
    run that does not say which cannot be checked."""
    value = cocotb.plusargs.get("cross_source")
    if value not in ("0", "1"):
        raise AssertionError(f"plusarg +cross_source=0|1 missing or malformed: {value!r}")
    return value == "1"


GS_EXE = (EXE[model.OP_GATHER], EXE[model.OP_SCATTER])


class Command:
    serial = 0

    def __init__(self, word, ecc=False, poison=None):
        Command.serial += 1
        self.serial = Command.serial
        self.word = word
        self.ecc = ecc
        self.poison = poison          # step whose operand is uncorrectable
        self.info = expected_info(word)
        self.nsteps = self.info["nsteps"]
        self.dot = self.info["exe"] == EXE[model.OP_DOT]
        self.gather = self.info["exe"] == EXE[model.OP_GATHER]
        self.scatter = self.info["exe"] == EXE[model.OP_SCATTER]
        self.lanes = 4 if self.info["ew16"] else 8
        self.dead = False             # the poisoned step went through the datapath
        self.start_cycle = None       # cycle of its START verdict
        self.retired_cycle = None

    def __repr__(self):
        return f"cmd#{self.serial}({model.decode(self.word)})"


class ChannelModel:
    def __init__(self):
        self.fifo = deque()
        self.program = deque()   # commands software will push
        self.pushing = None      # the command pushed in the next cycle
        self.refill_until = 0    # the head is hidden by a refill before this cycle
        self.active = None       # started command, until it retires
        self.aborting = False
        self.halted = False
        self.progress = 0
        self.written = 0
        self.tag = 0
        self.err_code = 0
        self.err_tag = 0
        self.err_written = 0
        self.in_seq = False
        self.quiet_until = 0     # status is not compared until this cycle
        self.eligible_since = None
        self.others_presented = 0
        self.last_report = None  # cycle of its last report that left steps to go
        self.others_given = 0
        self.retired = []        # commands in retirement order
        self.reserved_since = None  # cycle of the head's first WAIT verdict
        self.flags = 0           # sticky flags (GATHER_OOR, SCATTER_OOR)

    def state(self):
        if self.halted:
            return CH_HALTED
        if self.aborting:
            return CH_ABORTING
        if self.active is not None:
            return CH_ACTIVE
        return CH_WAITING if self.fifo else CH_IDLE

    def head_valid(self, cycle):
        return bool(self.fifo) and cycle >= self.refill_until


class SchedBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.channels = int(dut.CHANNELS.value)
        self.nreg = int(dut.NREG.value)
        self.slice = int(dut.SLICE.value)
        self.cross_source = cross_source_plusarg()
        self.chan = [ChannelModel() for _ in range(self.channels)]
        self.cycle = 0
        self.expect = []          # [chan, kind, first, last]
        self.init_done = 1
        # Sequencer model
        self.cur = None           # {"chan", "next", "nsteps", "count", "cmd"}
        self.pre = None
        self.credits = WQ_DEPTH
        self.reports = deque()    # reports waiting to be driven
        self.issue_rate = 0.8
        # Datapath and write queue models
        self.pipeline = []        # [due, chan, cmd, step]
        # Abort events waiting to be driven: {source, chan, marker, since};
        # the marker entry enters the write queue once its abort is driven.
        self.pending_aborts = []
        self.pair_aborts = False  # hold an abort until the other source has one
        self.abort_source_any = False  # either source for any command
        self.wq = deque()         # entries {write, last, aborted, chan, cmd, inc, flags}
        self.wq_events = deque()  # {write, inc, flags, chan, retire (aborted) or None}
        self.flag_rate = 0.0      # chance that a live entry of any command carries a flag
        self.gs_flag_rate = 0.2   # chance for a gather/scatter entry
        self.clear_with_flag = 0.0  # chance of a CLEAR_FLAGS beside an entry with flags
        self.grant_rate = 0.7
        self.fe_pulses = deque()  # (chan, kind) to drive next
        self.halt_policy = "resume"
        self.halt_delay = (5, 40)
        self.halt_release = {}    # chan -> cycle to release its halt
        # Statistics
        self.stats = {}
        self.starts_while_waiting = 0
        # Upsets in the raw head registers: the chance per cycle that one
        # channel's head shows one flipped bit for one cycle (the FIFO
        # corrects it in place by the next).
        self.upset_rate = 0.0
        self.flip_mask = 0
        self.prev_flip_mask = 0
        # Chance that a FLUSH comes with a push in its cycle (kept as the
        # only entry).
        self.flush_with_push = 0.0
        self.push_rate = 0.3      # chance a cycle that software pushes its next command
        self.push_with_retire = 0.0  # chance of a push in the cycle the only entry retires
        self.driven_valid = 0
        self.driven_push = 0

    def count(self, key):
        self.stats[key] = self.stats.get(key, 0) + 1

    async def start(self):
        dut = self.dut
        # Reset is asserted before the first evaluation, so no edge of the
        # random initial state is ever seen out of reset.
        dut.rst_ni.value = Immediate(0)
        for name in ("fifo_sched_head_valid_i", "fifo_sched_level_flat_i", "fe_sched_push_i",
                     "fifo_sched_head_flat_i", "fifo_sched_head_ecc_err_i",
                     "fifo_sched_head_flip_flat_i", "dp_sched_abort_code_i", "gs_sched_abort_code_i",
                     "seq_sched_ctx_ready_i", "seq_sched_rpt_valid_i", "seq_sched_rpt_i",
                     "dp_sched_abort_valid_i", "dp_sched_abort_chan_i", "gs_sched_abort_valid_i",
                     "gs_sched_abort_chan_i", "wq_sched_write_inc_i", "wq_sched_flag_valid_i",
                     "wq_sched_flag_chan_i", "wq_sched_flags_i", "wq_sched_retire_valid_i",
                     "wq_sched_retire_chan_i", "wq_sched_retire_aborted_i", "wq_sched_write_valid_i",
                     "wq_sched_write_chan_i", "fe_sched_resume_i", "fe_sched_flush_i",
                     "fe_sched_clear_flags_i", "fe_chk_win_we_i", "fe_chk_win_chan_i",
                     "fe_chk_win_sel_i", "fe_chk_win_base_i", "fe_chk_win_limit_i",
                     "fe_chk_lock_set_i", "fe_chk_query_addr_i"):
            getattr(dut, name).value = 0
        dut.init_done_i.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(watchdog(dut))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    # ------------------------------------------------------------------------
    # Expectations of events
    # ------------------------------------------------------------------------
    def expect_event(self, chan, kind):
        self.expect.append([chan, kind, self.cycle, self.cycle + EVENT_WINDOW])
        self.quiet(chan)

    def quiet(self, chan, cycles=EVENT_WINDOW + 1):
        self.chan[chan].quiet_until = max(self.chan[chan].quiet_until, self.cycle + cycles)

    def observe_event(self, chan, kind):
        for item in self.expect:
            if item[0] == chan and item[1] == kind and item[2] <= self.cycle <= item[3]:
                self.expect.remove(item)
                return
        raise AssertionError(f"cycle {self.cycle}: unexpected {kind} on channel {chan}; "
                             f"expected {self.expect}")

    def check_deadlines(self):
        late = [item for item in self.expect if item[3] < self.cycle]
        assert not late, f"cycle {self.cycle}: events never seen: {late}"

    # ------------------------------------------------------------------------
    # One clock
    # ------------------------------------------------------------------------
    async def step(self):
        dut = self.dut
        self.drive()
        await Timer(1, unit="ns")
        await ReadOnly()
        out = self.sample()
        self.check_outputs(out)
        self.edge(out)
        self.advance(out)
        self.cycle += 1
        self.check_deadlines()
        await FallingEdge(dut.clk_i)

    def drive(self):
        dut = self.dut
        valid = 0
        heads = 0
        ecc = 0
        levels = 0
        push = 0
        for index, ch in enumerate(self.chan):
            if ch.head_valid(self.cycle):
                valid |= 1 << index
                heads |= ch.fifo[0].word << (index * CMD_BITS)
                ecc |= int(ch.fifo[0].ecc) << index
            levels |= len(ch.fifo) << (index * LEVEL_BITS)
            if ch.pushing is not None:
                push |= 1 << index
        self.driven_valid = valid
        self.driven_push = push
        dut.fifo_sched_head_valid_i.value = valid
        dut.fifo_sched_level_flat_i.value = levels
        dut.fe_sched_push_i.value = push
        dut.fifo_sched_head_flat_i.value = heads
        self.flip_mask = 0
        if valid and self.rng.random() < self.upset_rate:
            chan = self.rng.choice([index for index in range(self.channels) if (valid >> index) & 1])
            self.flip_mask = 1 << (chan * CMD_BITS + self.rng.randrange(CMD_BITS))
            self.count("head upset")
        dut.fifo_sched_head_flip_flat_i.value = self.flip_mask
        dut.fifo_sched_head_ecc_err_i.value = ecc
        dut.init_done_i.value = self.init_done
        dut.seq_sched_ctx_ready_i.value = int(self.pre is None)
        self.driven_report = self.reports.popleft() if self.reports else None
        dut.seq_sched_rpt_valid_i.value = int(self.driven_report is not None)
        dut.seq_sched_rpt_i.value = pack(self.driven_report or {}, RPT_FIELDS)
        self.driven_aborts = self.pick_aborts()
        for source in ("dp", "gs"):
            item = next((a for a in self.driven_aborts if a["source"] == source), None)
            getattr(dut, f"{source}_sched_abort_valid_i").value = int(item is not None)
            getattr(dut, f"{source}_sched_abort_chan_i").value = (
                item["chan"] if item else self.rng.randrange(8))
            getattr(dut, f"{source}_sched_abort_code_i").value = (
                item["code"] if item else self.rng.randrange(16))
        event = self.wq_events.popleft() if self.wq_events else None
        self.driven_event = event
        write = event is not None and event["write"]
        flagged = event is not None and event["flags"] != 0
        retire = event is not None and event["retire"] is not None
        dut.wq_sched_write_valid_i.value = int(write)
        dut.wq_sched_write_chan_i.value = event["chan"] if write else 0
        # The increment and flag lines carry garbage when their valid is low.
        dut.wq_sched_write_inc_i.value = event["inc"] if write else self.rng.getrandbits(13)
        dut.wq_sched_flag_valid_i.value = int(flagged)
        dut.wq_sched_flag_chan_i.value = event["chan"] if flagged else self.rng.randrange(8)
        dut.wq_sched_flags_i.value = event["flags"] if flagged else self.rng.getrandbits(2)
        dut.wq_sched_retire_valid_i.value = int(retire)
        dut.wq_sched_retire_chan_i.value = event["chan"] if retire else 0
        dut.wq_sched_retire_aborted_i.value = int(event["retire"]) if retire else 0
        if flagged and self.rng.random() < self.clear_with_flag:
            self.fe_pulses.append((event["chan"], "clear"))
        resume = flush = clear = 0
        self.driven_pulses = []
        while self.fe_pulses:
            chan, kind = self.fe_pulses.popleft()
            self.driven_pulses.append((chan, kind))
            if kind == "resume":
                resume |= 1 << chan
            elif kind == "flush":
                flush |= 1 << chan
            else:
                clear |= 1 << chan
        dut.fe_sched_resume_i.value = resume
        dut.fe_sched_flush_i.value = flush
        dut.fe_sched_clear_flags_i.value = clear

    def sample(self):
        dut = self.dut
        out = {name: int(getattr(dut, name).value) for name in (
            "sched_fifo_pop_o", "sched_fifo_flush_o", "sched_chk_valid_o", "sched_chk_chan_o",
            "chk_sched_verdict_o", "chk_sched_err_o", "chk_sched_cancel_o",
            "sched_seq_ctx_valid_o", "sched_seq_ctx_o",
            "sched_seq_abort_o", "sched_dp_info_flat_o", "sched_fe_status_flat_o",
            "sched_fe_done_o", "sched_fe_error_o", "sched_fe_flag_o", "sched_tmr_mismatch_o",
            "chk_tmr_mismatch_o")}
        # The scheduler's reservation output to the checker (a port of the
        # unit; the wrapper keeps it internal).
        out["sched_chk_reserved_o"] = int(dut.u_dut.sched_chk_reserved_o.value)
        return out

    # ------------------------------------------------------------------------
    # Checks of this cycle's outputs against the channel model
    # ------------------------------------------------------------------------
    def check_outputs(self, out):
        where = f"cycle {self.cycle}"
        assert out["sched_tmr_mismatch_o"] == 0 and out["chk_tmr_mismatch_o"] == 0, (
            f"{where}: TMR mismatch without an upset")
        for index, ch in enumerate(self.chan):
            status = unpack(slice_of(out["sched_fe_status_flat_o"], index, STATUS_BITS), STATUS_FIELDS)
            # Flags are exact in every cycle: set the cycle after their entry
            # leaves the queue, cleared the cycle after CLEAR_FLAGS.
            assert status["flags"] == ch.flags, (
                f"{where}: channel {index} sticky flags {status['flags']}, expected {ch.flags}")
            # So is STATE: WAITING exactly while commands are queued and none
            # is started or halted, also while the next head is refilled.
            want_state = ch.state()
            assert status["state"] == want_state, (
                f"{where}: channel {index} state {STATE_NAMES[status['state']] if status['state'] < 5 else status['state']}, "
                f"expected {STATE_NAMES[want_state]} (FIFO level {len(ch.fifo)})")
            if want_state == CH_WAITING and not (self.driven_valid >> index) & 1:
                self.count("waiting during a refill")
            if self.cycle < ch.quiet_until:
                continue
            assert status["tag"] == ch.tag, f"{where}: channel {index} tag {status['tag']}, expected {ch.tag}"
            assert (status["err_code"], status["err_tag"], status["err_written"]) == (
                ch.err_code, ch.err_tag, ch.err_written), (
                f"{where}: channel {index} error detail {status['err_code']}/{status['err_tag']}/"
                f"{status['err_written']}, expected {ch.err_code}/{ch.err_tag}/{ch.err_written}")
            if want_state in (CH_ACTIVE, CH_ABORTING):
                assert status["written"] == ch.written, (
                    f"{where}: channel {index} written {status['written']}, expected {ch.written}")
                if want_state == CH_ACTIVE:
                    assert status["next_step"] == ch.progress, (
                        f"{where}: channel {index} next_step {status['next_step']}, expected {ch.progress}")
                info = unpack(slice_of(out["sched_dp_info_flat_o"], index, INFO_BITS), INFO_FIELDS)
                assert info == ch.active.info, (
                    f"{where}: channel {index} datapath info {info}, expected {ch.active.info}")
            abort_level = (out["sched_seq_abort_o"] >> index) & 1
            assert abort_level == int(want_state == CH_ABORTING), (
                f"{where}: channel {index} sequencer abort {abort_level} in state {STATE_NAMES[want_state]}")

    # ------------------------------------------------------------------------
    # What the rising edge does
    # ------------------------------------------------------------------------
    def active_ranges(self, exclude):
        return {index: model.ranges(ch.active.word, self.nreg)
                for index, ch in enumerate(self.chan)
                if ch.active is not None and index != exclude}

    def older_reservations(self, chan):
        """Reservations of other channels older than chan's (all of them when
        chan holds none yet), as {channel: ranges of its waiting head}."""
        own = self.chan[chan].reserved_since
        return {index: model.ranges(ch.fifo[0].word, self.nreg)
                for index, ch in enumerate(self.chan)
                if index != chan and ch.reserved_since is not None
                and (own is None or ch.reserved_since < own)}

    def edge(self, out):
        where = f"cycle {self.cycle}"
        # Verdict on the registered candidate; a cancelled check applies
        # nothing and happens only beside an upset head.
        if out["sched_chk_valid_o"] and out["chk_sched_cancel_o"]:
            assert self.flip_mask or self.prev_flip_mask, (
                f"cycle {self.cycle}: check cancelled without an upset head")
            self.count("check cancelled")
        elif out["sched_chk_valid_o"]:
            self.verdict(out)
        self.prev_flip_mask = self.flip_mask
        # The context handshake (decided before this cycle's events).
        if out["sched_seq_ctx_valid_o"] and self.pre is None:
            self.accept(unpack(out["sched_seq_ctx_o"], CTX_FIELDS))
        # Events the bench drove this cycle. CLEAR_FLAGS first: a flag set in
        # the same cycle survives it.
        for chan, kind in self.driven_pulses:
            if kind == "clear":
                if self.chan[chan].flags:
                    self.count("flags cleared")
                self.chan[chan].flags = 0
        event = self.driven_event
        if event is not None and event["write"]:
            ch = self.chan[event["chan"]]
            assert ch.active is not None
            ch.written += event["inc"]
            if event["inc"] > 1:
                self.count("write of several elements")
            self.quiet(event["chan"])
        if event is not None and event["flags"]:
            ch = self.chan[event["chan"]]
            assert ch.active is not None
            new = event["flags"] & ~ch.flags
            ch.flags |= event["flags"]
            if new:
                self.expect_event(event["chan"], "flag")
                self.count("flag set")
                if event["retire"] is not None:
                    self.count("flag set with the retire")
                if any(chan == event["chan"] and kind == "clear" for chan, kind in self.driven_pulses):
                    self.count("flag set with a clear")
            else:
                # Every flag of the entry is already set: no FLAG event (an
                # event here would be unexpected in observe_event).
                self.count("flag already set")
        if self.driven_report is not None:
            report = self.driven_report
            ch = self.chan[report["chan"]]
            if ch.active is not None and not ch.aborting:
                ch.progress = report["next_step"]
            self.quiet(report["chan"])
        for item in self.driven_aborts:
            ch = self.chan[item["chan"]]
            assert ch.active is not None and not ch.aborting
            ch.aborting = True
            ch.abort_code = item["code"]
            ch.last_report = None
            self.quiet(item["chan"])
            self.count("abort")
            self.count(f"abort from {item['source']}")
            # The poisoned step's marker follows its abort into the queue.
            self.wq.append(item["marker"])
        if len(self.driven_aborts) == 2:
            self.count("aborts in one cycle")
        if event is not None and event["retire"] is not None:
            self.retire(event["chan"], event["retire"])
        for chan, kind in self.driven_pulses:
            ch = self.chan[chan]
            if kind == "resume":
                ch.halted = False
                self.count("resume")
                if ch.fifo:
                    self.count("resume with entries queued")
            elif kind == "flush":
                ch.halted = False
                self.expect_event(chan, "flush")
                self.count("flush")
            self.quiet(chan)
        # The DUT's FIFO pops and flushes, then this cycle's pushes; a pop
        # with entries behind hides the head for the refill, a push into a
        # queue that is otherwise empty is the head in the next cycle.
        for index, ch in enumerate(self.chan):
            pushed = (self.driven_push >> index) & 1
            if (out["sched_fifo_pop_o"] >> index) & 1:
                self.observe_event(index, "pop")
                assert (self.driven_valid >> index) & 1, (
                    f"{where}: channel {index} popped without a valid head")
                if len(ch.fifo) > 1:
                    ch.refill_until = self.cycle + self.rng.randint(*REFILL_CYCLES)
                    self.count("pop with entries behind")
                elif pushed:
                    self.count("push with the pop of the only entry")
                ch.fifo.popleft()
                self.quiet(index)
            if (out["sched_fifo_flush_o"] >> index) & 1:
                self.observe_event(index, "flush")
                ch.fifo.clear()
                ch.refill_until = 0
                if pushed:
                    self.count("push with a flush")
                self.quiet(index)
            if pushed:
                ch.fifo.append(ch.pushing)
                ch.pushing = None
                self.quiet(index)
            if (out["sched_fe_done_o"] >> index) & 1:
                self.observe_event(index, "done")
            if (out["sched_fe_error_o"] >> index) & 1:
                self.observe_event(index, "error")
            if (out["sched_fe_flag_o"] >> index) & 1:
                self.observe_event(index, "flag")
        if any((out["sched_seq_abort_o"] >> index) & 1 for index in range(self.channels)):
            self.seq_abort(out["sched_seq_abort_o"])
        self.fairness_bookkeeping(out)

    def verdict(self, out):
        chan = out["sched_chk_chan_o"]
        ch = self.chan[chan]
        where = f"cycle {self.cycle}: candidate channel {chan}"
        assert chan < self.channels, f"{where}: no such channel"
        assert self.init_done, f"{where}: a candidate before the pool is zeroized"
        assert ch.fifo and ch.active is None and not ch.halted, (
            f"{where}: not a waiting channel (state {STATE_NAMES[ch.state()]})")
        head = ch.fifo[0]
        got = (VERDICT.get(out["chk_sched_verdict_o"], "invalid"), out["chk_sched_err_o"])
        reserved = self.older_reservations(chan)
        # The scheduler hands the checker exactly the older reservations.
        want_mask = sum(1 << index for index in reserved)
        assert out["sched_chk_reserved_o"] == want_mask, (
            f"{where}: reserved mask 0x{out['sched_chk_reserved_o']:x}, expected 0x{want_mask:x} "
            f"(reservation cycles {[c.reserved_since for c in self.chan]})")
        want = model.check(head.word, chan, {"rd": (0, self.nreg - 1), "wr": (0, self.nreg - 1)},
                           self.active_ranges(chan), self.nreg, head.ecc, reserved=reserved)
        if reserved and want == ("wait", 0) and model.check(
                head.word, chan, {"rd": (0, self.nreg - 1), "wr": (0, self.nreg - 1)},
                self.active_ranges(chan), self.nreg, head.ecc) != ("wait", 0):
            self.count("wait on a reservation only")
        # The check reads the active commands and reservations from flops in
        # the check cycle: a command that retired in an earlier cycle no
        # longer holds the candidate back, so the verdict is the model's.
        assert got == want, (
            f"{where}: verdict {got}, model {want} for head {head} against active "
            f"{self.active_ranges(chan)} and older reservations {reserved}")
        self.count(f"verdict/{got[0]}/{got[1]}")
        if model.decode(head.word).opcode in (model.OP_GATHER, model.OP_SCATTER):
            self.count(f"gs verdict/{got[0]}/{got[1]}")
        if got[0] == "wait":
            if ch.reserved_since is None:
                ch.reserved_since = self.cycle
        else:
            ch.reserved_since = None
        if got[0] == "start":
            head.start_cycle = self.cycle
            c = model.decode(head.word)
            if any(other.state() == CH_WAITING and other.fifo and index != chan
                   for index, other in enumerate(self.chan)):
                self.starts_while_waiting += 1
            ch.tag = c.tag
            self.quiet(chan)
            if c.count == 0:
                self.expect_event(chan, "pop")
                self.expect_event(chan, "done")
                ch.retired.append(head)
                head.retired_cycle = self.cycle
                self.count("zero-count")
                if len(ch.fifo) > 1:
                    self.count("zero-count with entries behind")
            else:
                ch.active = head
                ch.progress = 0
                ch.written = 0
        elif got[0] == "reject":
            ch.tag = model.decode(head.word).tag
            ch.halted = True
            ch.err_code = got[1]
            ch.err_tag = ch.tag
            ch.err_written = 0
            ch.retired.append(head)
            head.retired_cycle = self.cycle
            self.expect_event(chan, "pop")
            self.expect_event(chan, "error")
            self.schedule_release(chan)

    def retire(self, chan, aborted):
        ch = self.chan[chan]
        assert ch.active is not None
        cmd = ch.active
        if aborted:
            assert ch.aborting
            ch.halted = True
            ch.err_code = ch.abort_code
            ch.err_tag = cmd.info["tag"]
            ch.err_written = ch.written
            self.expect_event(chan, "error")
            self.schedule_release(chan)
        else:
            self.expect_event(chan, "done")
            if len(ch.fifo) > 1:
                self.count("retire with entries behind")
        self.expect_event(chan, "pop")
        ch.active = None
        ch.aborting = False
        ch.last_report = None
        ch.retired.append(cmd)
        cmd.retired_cycle = self.cycle
        self.count("retire")

    def schedule_release(self, chan):
        self.halt_release[chan] = self.cycle + self.rng.randint(*self.halt_delay)

    def accept(self, ctx):
        chan = ctx["chan"]
        where = f"cycle {self.cycle}: context of channel {chan}"
        ch = self.chan[chan]
        assert chan < self.channels and ch.active is not None and not ch.aborting, (
            f"{where}: channel not active")
        assert not ch.in_seq, f"{where}: channel already in the sequencer"
        info = unpack(ctx["info"], INFO_FIELDS)
        assert info == ch.active.info, f"{where}: info {info}, expected {ch.active.info}"
        assert ctx["next_step"] == ch.progress < ch.active.nsteps, (
            f"{where}: next_step {ctx['next_step']}, progress {ch.progress} of {ch.active.nsteps}")
        ch.in_seq = True
        entry = {"chan": chan, "next": ctx["next_step"], "nsteps": ch.active.nsteps, "count": 0,
                 "cmd": ch.active}
        if self.cur is None:
            self.cur = entry
        else:
            self.pre = entry
        # Slice fairness: contexts given to others since this channel left.
        if ch.last_report is not None:
            assert ch.others_given <= self.channels - 1, (
                f"{where}: {ch.others_given} slices went to other channels since it left the "
                f"sequencer (round robin allows {self.channels - 1})")
            ch.last_report = None
        for index, other in enumerate(self.chan):
            if index != chan and other.last_report is not None and other.last_report < self.cycle - 1:
                other.others_given += 1
        self.count("context")

    def seq_abort(self, mask):
        for slot in ("cur", "pre"):
            entry = getattr(self, slot)
            if entry is not None and (mask >> entry["chan"]) & 1:
                self.reports.append({"chan": entry["chan"], "next_step": entry["next"],
                                     "all_issued": 0})
                self.chan[entry["chan"]].in_seq = False
                setattr(self, slot, None)
        if self.cur is None and self.pre is not None:
            self.cur, self.pre = self.pre, None

    def fairness_bookkeeping(self, out):
        """Start round robin: a waiting channel is offered as a candidate
        before any other channel is offered twice."""
        presented = out["sched_chk_chan_o"] if out["sched_chk_valid_o"] else None
        for index, ch in enumerate(self.chan):
            eligible = (ch.state() == CH_WAITING and self.init_done
                        and (self.driven_valid >> index) & 1)
            if not eligible:
                ch.eligible_since = None
                ch.others_presented = 0
                continue
            if ch.eligible_since is None:
                ch.eligible_since = self.cycle
            if presented == index:
                ch.eligible_since = self.cycle
                ch.others_presented = 0
            elif presented is not None and self.cycle >= ch.eligible_since + 2:
                ch.others_presented += 1
                assert ch.others_presented <= self.channels - 1, (
                    f"cycle {self.cycle}: channel {index} has waited through "
                    f"{ch.others_presented} other candidates (round robin allows {self.channels - 1})")

    # ------------------------------------------------------------------------
    # Behavioural models: software, sequencer, datapath, write queue
    # ------------------------------------------------------------------------
    def advance(self, out):
        rng = self.rng
        # Software pushes its program (in the next cycle) and releases halts.
        for index, ch in enumerate(self.chan):
            if (ch.program and ch.pushing is None and len(ch.fifo) < FIFO_DEPTH
                    and rng.random() < self.push_rate):
                ch.pushing = ch.program.popleft()
            release = self.halt_release.get(index)
            if release is not None and self.cycle >= release and ch.halted:
                del self.halt_release[index]
                policy = self.halt_policy if self.halt_policy != "mixed" else rng.choice(
                    ["resume", "flush"])
                self.fe_pulses.append((index, policy))
                if (policy == "flush" and ch.program and ch.pushing is None
                        and len(ch.fifo) < FIFO_DEPTH and rng.random() < self.flush_with_push):
                    ch.pushing = ch.program.popleft()
            if rng.random() < 0.01:
                self.fe_pulses.append((index, "clear"))
        # Sequencer: one step a cycle at most, SLICE steps a slice.
        if self.cur is not None and self.credits > 0 and rng.random() < self.issue_rate:
            entry = self.cur
            step = entry["next"]
            self.credits -= 1
            # The pool and datapath keep the sequencer's order.
            due = self.cycle + rng.randint(3, 8)
            if self.pipeline:
                due = max(due, self.pipeline[-1][0])
            self.pipeline.append([due, entry["chan"], entry["cmd"], step])
            entry["next"] += 1
            entry["count"] += 1
            if entry["next"] == entry["nsteps"]:
                self.leave(entry, all_issued=1)
            elif entry["count"] == self.slice:
                if self.pre is not None:
                    self.leave(entry, all_issued=0)
                else:
                    entry["count"] = 0
        # Datapath and gather/scatter unit: one entry per step, in order. A
        # scatter entry writes a run of elements (its increment) and may be a
        # last entry without a write; gather and scatter entries may carry
        # their out-of-range flag. A poisoned step reports an abort (the
        # unit's own source for gather and scatter); its marker follows.
        while self.pipeline and self.pipeline[0][0] <= self.cycle:
            _, chan, cmd, step = self.pipeline.pop(0)
            last = step == cmd.nsteps - 1
            entry = {"write": 0, "last": 0, "aborted": 0, "inc": 1, "flags": 0, "chan": chan}
            if cmd.dead:
                pass
            elif cmd.poison is not None and step == cmd.poison:
                cmd.dead = True
                entry.update(last=1, aborted=1)
                gs_cmd = cmd.gather or cmd.scatter
                source = "gs" if gs_cmd else "dp"
                if self.abort_source_any:
                    source = rng.choice(["dp", "gs"])
                # The cause the source reports, saved until the marker retires.
                code = rng.choice([model.ERR_UNCORRECTABLE,
                                   model.ERR_GS_PARITY if source == "gs" else model.ERR_ACC_ECC])
                self.pending_aborts.append({"source": source, "chan": chan, "marker": entry,
                                            "since": self.cycle, "code": code})
                continue
            elif cmd.dot:
                entry.update(write=int(last), last=int(last))
            else:
                entry.update(write=1, last=int(last))
                if cmd.scatter:
                    entry["inc"] = rng.randint(1, 2 * cmd.lanes)
                    if last and rng.random() < 0.3:
                        entry["write"] = 0   # skipped elements behind no run
                if (cmd.gather or cmd.scatter) and rng.random() < self.gs_flag_rate:
                    entry["flags"] = model.FLAG_GATHER_OOR if cmd.gather else model.FLAG_SCATTER_OOR
                elif rng.random() < self.flag_rate:
                    entry["flags"] = rng.randint(1, 3)
            self.wq.append(entry)
        # Write queue: one entry leaves a cycle; writes wait for a grant.
        if self.wq and not self.wq_events:
            head = self.wq[0]
            if not head["write"] or rng.random() < self.grant_rate:
                self.wq.popleft()
                self.credits += 1
                self.wq_events.append({"write": head["write"], "inc": head["inc"],
                                       "flags": head["flags"], "chan": head["chan"],
                                       "retire": head["aborted"] if head["last"] else None})
        # Software may push in the cycle its channel's only entry retires.
        for event in self.wq_events:
            ch = self.chan[event["chan"]]
            if (event["retire"] is not None and len(ch.fifo) == 1 and ch.program
                    and ch.pushing is None and rng.random() < self.push_with_retire):
                ch.pushing = ch.program.popleft()

    def pick_aborts(self):
        """Abort events to drive this cycle, at most one a source. In pairing
        mode an abort waits (a bounded time) for one of the other source, so
        that both pulse in one cycle for two channels."""
        picked = []
        for source in ("dp", "gs"):
            item = next((a for a in self.pending_aborts if a["source"] == source), None)
            if item is not None:
                picked.append(item)
        if self.pair_aborts and len(picked) == 1 and self.cycle - picked[0]["since"] < 60:
            picked = []
        for item in picked:
            self.pending_aborts.remove(item)
        return picked

    def leave(self, entry, all_issued):
        self.reports.append({"chan": entry["chan"], "next_step": entry["next"],
                             "all_issued": all_issued})
        ch = self.chan[entry["chan"]]
        ch.in_seq = False
        if not all_issued:
            ch.last_report = self.cycle
            ch.others_given = 0
        self.cur, self.pre = self.pre, None
        if self.cur is not None:
            self.cur["count"] = 0

    def busy(self):
        return (any(ch.program or ch.fifo or ch.pushing is not None or ch.active is not None
                    for ch in self.chan)
                or self.halt_release or self.fe_pulses or self.pipeline or self.wq or self.wq_events
                or self.reports or self.expect or self.pending_aborts)

    async def step_until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await self.step()
        raise AssertionError(f"cycle {self.cycle}: {what} not seen within {limit} cycles")

    async def run(self, limit=60000):
        for _ in range(limit):
            if not self.busy():
                break
            await self.step()
        else:
            states = [STATE_NAMES[ch.state()] for ch in self.chan]
            raise AssertionError(f"not finished after {limit} cycles: states {states}, "
                                 f"fifos {[list(ch.fifo) for ch in self.chan]}")
        for _ in range(8):
            await self.step()
        for index, ch in enumerate(self.chan):
            assert ch.state() == CH_IDLE, f"channel {index} ends {STATE_NAMES[ch.state()]}"
        assert self.credits == WQ_DEPTH


async def watchdog(dut):
    for _ in range(MAX_CYCLES):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: test still running after {MAX_CYCLES} cycles")


# ---------------------------------------------------------------------------
# Command programs
# ---------------------------------------------------------------------------
def command(rng, base, span, opcode=None, nregs=None, **overrides):
    """A legal command whose groups lie in [base, base + span)."""
    opcode = opcode or rng.choice([1, 2, 3, 4, 5])
    ew16 = rng.randrange(2)
    lanes = 4 if ew16 else 8
    third = max(1, span // 3)
    nregs = nregs or rng.randint(1, third)
    nregs = min(nregs, third)
    count = (nregs - 1) * lanes + rng.randint(1, lanes)
    sf = int(opcode != model.OP_AXPY and rng.random() < 0.25)
    fields = dict(opcode=opcode, ew16=ew16, sf=sf, vd_head=base, vs1_head=base + third,
                  vs2_head=base + 2 * third, tag=rng.getrandbits(8), count=count,
                  scalar=rng.getrandbits(32))
    fields.update(overrides)
    return model.encode(**fields)


def gs_command(rng, base, span, opcode=None, **overrides):
    """A legal gather or scatter whose groups lie in [base, base + span): vd
    in the first third, vs1 in the second, the indices in the last; the
    scalar (source or destination length) fits its third, and is sometimes 0."""
    opcode = opcode or rng.choice([model.OP_GATHER, model.OP_SCATTER])
    ew16 = rng.randrange(2)
    lanes = 4 if ew16 else 8
    third = max(1, span // 3)
    count = rng.randint(1, 4 * third)      # index registers: ceil(count / 4)
    if opcode == model.OP_GATHER:
        count = min(count, lanes * third)  # destination registers
    scalar = 0 if rng.random() < 0.1 else rng.randint(1, lanes * third)
    if opcode == model.OP_SCATTER:
        count = min(count, lanes * third)  # source registers
    fields = dict(opcode=opcode, ew16=ew16, sf=0, vd_head=base, vs1_head=base + third,
                  vs2_head=base + 2 * third, tag=rng.getrandbits(8), count=count, scalar=scalar)
    fields.update(overrides)
    return model.encode(**fields)


def channel_region(bench, chan):
    span = bench.nreg // bench.channels
    return chan * span, span


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def retire_in_order(dut):
    """Independent channels run random commands to completion: one active
    command per channel in FIFO order, DONE events, status fields."""
    rng = random.Random(1 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.init_done = 1
    for chan in range(bench.channels):
        base, span = channel_region(bench, chan)
        for _ in range(12):
            if rng.random() < 0.1:
                word = command(rng, base, span, count=0)
            else:
                word = command(rng, base, span)
            bench.chan[chan].program.append(Command(word))
    await bench.run()
    for chan, ch in enumerate(bench.chan):
        assert len(ch.retired) == 12, f"channel {chan} retired {len(ch.retired)} of 12"
        serials = [cmd.serial for cmd in ch.retired]
        assert serials == sorted(serials), f"channel {chan} retired out of order: {serials}"
    assert bench.stats.get("zero-count", 0) > 0
    dut._log.info(f"stats {bench.stats}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def init_gates_starts(dut):
    """Commands queue but do not start before the pool is zeroized."""
    rng = random.Random(2 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.init_done = 0
    for chan in range(bench.channels):
        base, span = channel_region(bench, chan)
        for _ in range(3):
            bench.chan[chan].program.append(Command(command(rng, base, span)))
    for _ in range(300):
        await bench.step()
    assert not bench.stats, f"activity before init done: {bench.stats}"
    bench.init_done = 1
    await bench.run()
    assert bench.stats.get("retire", 0) == 3 * bench.channels


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def hazards_wait(dut):
    """Channels share one region: conflicting commands wait for each other
    (every verdict against the model), a waiting channel never blocks the
    others, and every command completes."""
    rng = random.Random(3 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    shared = min(96, bench.nreg)
    for chan in range(bench.channels):
        for _ in range(10):
            if rng.random() < 0.5:
                word = command(rng, 0, shared)
            else:
                base, span = channel_region(bench, chan)
                word = command(rng, base, span)
            bench.chan[chan].program.append(Command(word))
    await bench.run()
    assert bench.stats.get("verdict/wait/0", 0) > 20, f"few hazards seen: {bench.stats}"
    assert bench.starts_while_waiting > 10, (
        f"only {bench.starts_while_waiting} starts while another channel waited")
    dut._log.info(f"stats {bench.stats}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def waiting_channel_does_not_block(dut):
    """Channel 0 waits on channel 1's long command; the others start and
    retire meanwhile."""
    rng = random.Random(4 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.issue_rate = 0.3
    long_cmd = command(rng, 0, 3 * 40, opcode=model.OP_ADD, nregs=40, sf=0)
    bench.chan[1].program.append(Command(long_cmd))
    for _ in range(60):
        await bench.step()
    assert bench.chan[1].active is not None, "the long command did not start"
    reader = command(rng, 0, 3 * 40, opcode=model.OP_ADD, nregs=10,
                     vd_head=bench.nreg - 40, vs1_head=0, vs2_head=bench.nreg - 20, sf=0)
    bench.chan[0].program.append(Command(reader))
    for chan in range(2, bench.channels):
        base, span = channel_region(bench, chan)
        for _ in range(4):
            bench.chan[chan].program.append(Command(command(rng, base, span, nregs=2)))
    retired_before = bench.stats.get("retire", 0)
    while bench.chan[1].active is not None:
        await bench.step()
        assert bench.chan[0].active is None or bench.chan[1].active is None, "conflicting starts"
    others = bench.stats.get("retire", 0) - retired_before
    if bench.channels > 2:
        assert others >= 1, "no other channel retired while channel 0 waited"
    await bench.run()


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def rejects_halt_until_resume_or_flush(dut):
    """Rejected commands (ECC, ILLEGAL, RANGE, OVERLAP) retire at once with
    their code, raise ERROR and halt the channel; queued commands stay until
    RESUME starts the next or FLUSH drops them."""
    rng = random.Random(5 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.halt_policy = "mixed"
    for chan in range(bench.channels):
        base, span = channel_region(bench, chan)
        for _ in range(10):
            kind = rng.choice(["ok", "ok", "ecc", "illegal", "rsvd", "range", "overlap", "gather"])
            if kind == "ecc":
                cmd = Command(command(rng, base, span), ecc=True)
            elif kind == "illegal":
                cmd = Command(command(rng, base, span, opcode=rng.choice([0, 8, 63])))
            elif kind == "rsvd":
                cmd = Command(command(rng, base, span, rsvd_hi=1))
            elif kind == "range":
                cmd = Command(command(rng, base, span, vd_head=bench.nreg - 1, count=64 * 8))
            elif kind == "overlap":
                cmd = Command(command(rng, base, span, opcode=model.OP_ADD, nregs=4, sf=0,
                                      vd_head=base + 1, vs1_head=base, count=32))
            elif kind == "gather":
                cmd = Command(command(rng, base, span, opcode=model.OP_GATHER))
            else:
                cmd = Command(command(rng, base, span))
            bench.chan[chan].program.append(cmd)
    await bench.run()
    for key in ("verdict/reject/1", "verdict/reject/2", "verdict/reject/4", "verdict/reject/6",
                "resume", "flush"):
        assert bench.stats.get(key, 0) > 0, f"never saw {key}: {bench.stats}"
    dut._log.info(f"stats {bench.stats}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def aborts_retire_uncorrectable(dut):
    """An uncorrectable operand aborts the running command: ABORTING with the
    sequencer abort raised, retire as UNCORRECTABLE with the registers written
    so far, ERROR, halt until RESUME; the other channels run on."""
    rng = random.Random(6 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.halt_policy = "mixed"
    for chan in range(bench.channels):
        base, span = channel_region(bench, chan)
        for _ in range(8):
            word = command(rng, base, span)
            nsteps = expected_info(word)["nsteps"]
            poison = rng.randrange(nsteps) if rng.random() < 0.4 else None
            bench.chan[chan].program.append(Command(word, poison=poison))
    await bench.run()
    assert bench.stats.get("abort", 0) >= bench.channels, f"few aborts: {bench.stats}"


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def slices_round_robin(dut):
    """Every channel saturated with long commands: slices go round robin
    (checked at every context) and each command runs to completion."""
    rng = random.Random(7 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.issue_rate = 1.0
    bench.grant_rate = 1.0
    # Dot products: each destination is one register of the channel's own
    # region; the sources share the upper half of the pool (reads only).
    half = bench.nreg // 2
    nregs = half // 2
    for chan in range(bench.channels):
        base = chan * (half // bench.channels)
        for _ in range(3):
            ew16 = rng.randrange(2)
            lanes = 4 if ew16 else 8
            word = model.encode(opcode=model.OP_DOT, ew16=ew16, vd_head=base,
                                vs1_head=half + rng.randrange(0, half - nregs),
                                vs2_head=half + rng.randrange(0, half - nregs),
                                tag=rng.getrandbits(8), count=nregs * lanes,
                                scalar=rng.getrandbits(32))
            bench.chan[chan].program.append(Command(word))
    await bench.run()
    # Most slices switch channels; the last commands may run alone.
    least = 3 * bench.channels * (nregs // bench.slice) // 2
    assert bench.stats["context"] >= least, f"few slices (want {least}): {bench.stats}"
    dut._log.info(f"stats {bench.stats}")


def add_cmd(nreg, vd, vs1, vs2, nregs, sf=0, tag=0):
    """An int8 ADD over `nregs` whole registers (sf: vs2 unused)."""
    return model.encode(opcode=model.OP_ADD, ew16=0, sf=sf, vd_head=vd, vs1_head=vs1,
                        vs2_head=vs2, tag=tag, count=8 * nregs, scalar=0x11)


def noise_programs(bench, rng, channels, low, count):
    """Independent short commands on `channels`, each in its own slice of
    [low, NREG), so they share no register with the scenario."""
    span = (bench.nreg - low) // max(1, len(channels))
    for number, chan in enumerate(channels):
        base = low + number * span
        for _ in range(count):
            bench.chan[chan].program.append(Command(command(rng, base, span, nregs=2)))


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def reservation_stops_overtaking(dut):
    """Channel A's head waits on channel B's running writer; B then queues
    more writers to the same registers. A holds the older reservation, so it
    starts right after B's first writer retires and before B's second writer
    starts; B's later writers follow in order. Repeated for channel pairs in
    both round-robin orders."""
    rng = random.Random(8 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.issue_rate = 0.5
    nreg = bench.nreg
    pairs = [(0, 1), (1, 0), (2, 3), (3, 2), (0, bench.channels - 1), (bench.channels - 1, 0)]
    for round_number, (chan_a, chan_b) in enumerate(pairs):
        # B writes R = 0..31 from 100..171; A reads R's first half into 200..215.
        writers = [Command(add_cmd(nreg, 0, 100, 140, 32, tag=(0x10 * round_number + number) & 0xFF))
                   for number in range(4)]
        reader = Command(add_cmd(nreg, 200, 0, 0, 16, sf=1, tag=0xA0 + round_number))
        noise = [chan for chan in range(bench.channels) if chan not in (chan_a, chan_b)]
        noise_programs(bench, rng, noise, 216, 3)
        bench.chan[chan_b].program.append(writers[0])
        await bench.step_until(lambda: writers[0].start_cycle is not None, 500,
                               "B's first writer start")
        await bench.step_until(lambda: rng.random() < 0.1, 100, "a random delay")
        bench.chan[chan_a].program.append(reader)
        await bench.step_until(lambda: bench.chan[chan_a].reserved_since is not None, 500,
                               "A's first WAIT")
        assert writers[0].retired_cycle is None, "test needs B's first writer still running"
        for writer in writers[1:]:
            bench.chan[chan_b].program.append(writer)
        await bench.run()
        where = f"round {round_number} (A = channel {chan_a}, B = channel {chan_b})"
        first_retired = writers[0].retired_cycle
        assert reader.start_cycle is not None and writers[1].start_cycle is not None
        assert reader.start_cycle > first_retired, (
            f"{where}: A started at {reader.start_cycle}, before B's first writer retired at "
            f"{first_retired}")
        assert reader.start_cycle < writers[1].start_cycle, (
            f"{where}: B's second writer started at {writers[1].start_cycle}, overtaking A's "
            f"older reservation (A started at {reader.start_cycle})")
        bound = first_retired + bench.channels + 4
        assert reader.start_cycle <= bound, (
            f"{where}: A started {reader.start_cycle - first_retired} cycles after the "
            f"retirement it waited for (round robin allows {bench.channels + 4})")
        assert writers[1].start_cycle > reader.retired_cycle, f"{where}: B's second writer ran beside A"
        order = [cmd.serial for cmd in bench.chan[chan_b].retired[-4:]]
        assert order == [w.serial for w in writers], f"{where}: B retired out of order: {order}"
        dut._log.info(f"{where}: A started {reader.start_cycle - first_retired} cycles after B's "
                      f"first writer retired")
    dut._log.info(f"stats {bench.stats}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def waiting_commands_start_by_age(dut):
    """Three channels queue mutually conflicting commands behind one running
    writer, in every arrival order: they start in the order they first
    waited, whatever the round-robin position, each after the one before it
    retires. In odd rounds only the first waiter reads the writer's
    destination: the later ones conflict with no running command, only with
    the older reservations, and must wait all the same."""
    rng = random.Random(9 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.issue_rate = 0.6
    nreg = bench.nreg
    writer_chan = bench.channels - 1
    waiters = [0, 1, 2]
    orders = [[0, 1, 2], [2, 0, 1], [1, 2, 0], [0, 2, 1], [2, 1, 0], [1, 0, 2]]
    for round_number, arrival in enumerate(orders):
        # The writer fills R = 0..31; every waiter reads R and writes 200..207.
        writer = Command(add_cmd(nreg, 0, 100, 140, 32, tag=0xF0 + round_number))
        bench.chan[writer_chan].program.append(writer)
        await bench.step_until(lambda: writer.start_cycle is not None, 500, "writer start")
        queued = {}
        for position, chan in enumerate(arrival):
            source = 8 * chan if position == 0 or round_number % 2 == 0 else 232 + 8 * chan
            cmd = Command(add_cmd(nreg, 200, source, 0, 8, sf=1, tag=0x10 * round_number + chan))
            queued[chan] = cmd
            bench.chan[chan].program.append(cmd)
            await bench.step_until(lambda: bench.chan[chan].reserved_since is not None, 500,
                                   f"channel {chan}'s first WAIT")
        assert writer.retired_cycle is None, "test needs the writer still running"
        ages = [bench.chan[chan].reserved_since for chan in arrival]
        assert ages == sorted(ages), f"reservation cycles {ages} out of arrival order"
        await bench.run()
        starts = sorted(waiters, key=lambda chan: queued[chan].start_cycle)
        assert starts == arrival, (
            f"arrival order {arrival}, start order {starts} (start cycles "
            f"{ {chan: queued[chan].start_cycle for chan in waiters} })")
        assert queued[arrival[0]].start_cycle > writer.retired_cycle
        for earlier, later in zip(arrival, arrival[1:]):
            assert queued[later].start_cycle > queued[earlier].retired_cycle, (
                f"channel {later} started before channel {earlier} retired")
    assert bench.stats.get("wait on a reservation only", 0) >= len(orders), (
        f"later waiters never held back by a reservation alone: {bench.stats}")
    dut._log.info(f"stats {bench.stats}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def abort_sources_same_cycle(dut):
    """Uncorrectable operands on many channels at once, the datapath's and the
    gather/scatter unit's aborts held until both pulse in one cycle for two
    channels: each channel aborts, retires UNCORRECTABLE with its registers
    written, and halts; the others run on."""
    rng = random.Random(10 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.pair_aborts = True
    bench.halt_delay = (2, 8)
    # The integrated design aborts element-wise commands from the lane
    # datapath and gather/scatter from the unit; the cross-source variant
    # lets either source abort any command, which the scheduler cannot tell
    # apart.
    bench.abort_source_any = bench.cross_source
    for chan in range(bench.channels):
        base, span = channel_region(bench, chan)
        for _ in range(16):
            if rng.random() < 0.5:
                word = gs_command(rng, base, span)
            else:
                word = command(rng, base, span, nregs=rng.randint(2, 6))
            nsteps = expected_info(word)["nsteps"]
            poison = rng.randrange(nsteps) if nsteps and rng.random() < 0.8 else None
            bench.chan[chan].program.append(Command(word, poison=poison))
    await bench.run()
    dut._log.info(f"stats {bench.stats}")
    assert bench.stats.get("abort from dp", 0) >= 4, bench.stats
    assert bench.stats.get("abort from gs", 0) >= 4, bench.stats
    assert bench.stats.get("aborts in one cycle", 0) >= 3, (
        f"the two sources seldom pulsed together: {bench.stats}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def flags_and_written(dut):
    """Entries leaving the write queue set sticky flags (a FLAG event when a
    flag is new, also in the cycle of the command's retire) until
    CLEAR_FLAGS, and a flag set in the cycle of a clear survives it; each
    written entry adds its increment to WRITTEN (a scatter run: several
    elements). Gather and scatter commands carry their own flags; in the
    cross-source variant element-wise entries carry flags too."""
    rng = random.Random(11 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.halt_delay = (2, 8)
    bench.flag_rate = 0.2 if bench.cross_source else 0.0
    bench.gs_flag_rate = 0.3
    bench.clear_with_flag = 0.1
    for chan in range(bench.channels):
        base, span = channel_region(bench, chan)
        for _ in range(16):
            if rng.random() < 0.6:
                word = gs_command(rng, base, span)
            else:
                word = command(rng, base, span)
            nsteps = expected_info(word)["nsteps"]
            poison = rng.randrange(nsteps) if nsteps and rng.random() < 0.15 else None
            bench.chan[chan].program.append(Command(word, poison=poison))
    # CLEAR_FLAGS often, so that some land in the cycle a flag is set.
    cleared = 0
    while bench.busy():
        for chan in range(bench.channels):
            if rng.random() < 0.02:
                bench.fe_pulses.append((chan, "clear"))
                cleared += 1
        await bench.step()
        assert bench.cycle < 60000, "flags_and_written did not finish"
    for _ in range(8):
        await bench.step()
    dut._log.info(f"stats {bench.stats}")
    assert bench.stats.get("flag set", 0) >= 3 * bench.channels, bench.stats
    assert bench.stats.get("flag set with the retire", 0) >= 1, bench.stats
    assert bench.stats.get("flag set with a clear", 0) >= 1, bench.stats
    assert bench.stats.get("flag already set", 0) >= 1, bench.stats
    assert bench.stats.get("flags cleared", 0) >= 10, bench.stats
    assert bench.stats.get("write of several elements", 0) >= 20, bench.stats
    assert bench.stats.get("gs verdict/start/0", 0) >= 20, bench.stats


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def flag_event_only_when_new(dut):
    """Every entry of long commands on two channels carries a flag: the first
    entry with a flag not yet set gives a FLAG event, later entries with the
    same flags give none (any such event is unexpected in the bench) until a
    CLEAR_FLAGS, after which the next flagged entry gives an event again;
    flags stay sticky across the command's retire and the next command."""
    rng = random.Random(12 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.flag_rate = 1.0
    bench.gs_flag_rate = 1.0
    bench.halt_delay = (2, 8)
    chans = sorted({0, bench.channels - 1})
    for chan in chans:
        base, span = channel_region(bench, chan)
        for _ in range(4):
            if rng.random() < 0.5:
                word = gs_command(rng, base, span, opcode=model.OP_GATHER)
            else:
                word = command(rng, base, span, opcode=model.OP_ADD, nregs=8)
            bench.chan[chan].program.append(Command(word))
    # CLEAR_FLAGS now and then, at most every 40 cycles a channel.
    last_clear = {chan: 0 for chan in chans}
    while bench.busy():
        for chan in chans:
            if bench.cycle - last_clear[chan] >= 40 and rng.random() < 0.05:
                bench.fe_pulses.append((chan, "clear"))
                last_clear[chan] = bench.cycle
        await bench.step()
        assert bench.cycle < 20000, "flag_event_only_when_new did not finish"
    for _ in range(8):
        await bench.step()
    dut._log.info(f"stats {bench.stats}")
    assert bench.stats.get("flag already set", 0) >= 20, bench.stats
    assert bench.stats.get("flag set", 0) >= len(chans), bench.stats
    assert bench.stats.get("flags cleared", 0) >= 2, bench.stats


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def head_upsets_cancel_decisions(dut):
    """Commands on every channel over one shared region, so most checks meet a
    hazard, while single-bit upsets hit the raw head registers (one cycle
    each, corrected in place). Every verdict that is not cancelled matches the
    model, so a dirty active or reserved head never lets a conflicting command
    start; the datapath fields of every running command stay those of its
    corrected head; some picks and checks are cancelled and all commands
    finish, with aborts reporting their source's code."""
    rng = random.Random(13 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.upset_rate = 0.3
    span = min(64, bench.nreg)
    for chan in range(bench.channels):
        for number in range(6):
            word = command(rng, 0, span, nregs=rng.randint(1, 8))
            poison = 0 if number == 2 else None
            bench.chan[chan].program.append(Command(word, poison=poison))
    await bench.run()
    dut._log.info(f"stats {bench.stats}")
    assert bench.stats.get("head upset", 0) >= 50, bench.stats
    assert bench.stats.get("check cancelled", 0) >= 5, bench.stats
    assert bench.stats.get("verdict/wait/0", 0) >= 5, bench.stats
    assert bench.stats.get("abort", 0) >= bench.channels, bench.stats


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def state_waiting_while_queued(dut):
    """STATE reads WAITING in every cycle a channel's FIFO holds commands and
    none is started or halted, and IDLE only when the FIFO is empty: after a
    retirement, a zero-count command and a RESUME with commands queued behind
    (the next head hidden by its refill), after a FLUSH with a push in its
    cycle, and with a push in the cycle the only entry retires."""
    rng = random.Random(14 + stimulus_seed_plusarg())
    bench = SchedBench(dut, rng)
    await bench.start()
    bench.halt_policy = "mixed"
    bench.halt_delay = (2, 12)
    bench.flush_with_push = 1.0
    bench.push_with_retire = 0.5
    bench.push_rate = 0.1
    for chan in range(bench.channels):
        base, span = channel_region(bench, chan)
        for _ in range(24):
            kind = rng.choice(["short", "short", "zero", "zero", "illegal"])
            if kind == "zero":
                word = command(rng, base, span, count=0)
            elif kind == "illegal":
                word = command(rng, base, span, opcode=63)
            else:
                word = command(rng, base, span, nregs=rng.randint(1, 2))
            bench.chan[chan].program.append(Command(word))
    await bench.run()
    dut._log.info(f"stats {bench.stats}")
    for key in ("waiting during a refill", "retire with entries behind",
                "zero-count with entries behind", "resume with entries queued", "push with a flush",
                "push with the pop of the only entry"):
        assert bench.stats.get(key, 0) > 0, f"never saw {key}: {bench.stats}"
