"""cocotb tests of iv_lane_dp. The bench plays the sequencer and the pool,
feeding command responses step by step (channels interleaved by slices, other
requesters' responses and idle cycles between), each with its decode-stage tag
one cycle ahead as the pool gives it, and checks every write-queue entry and
abort against the reference model; dot and axpy also against NumPy. Upsets
of the stored dot accumulators are injected into the design's accumulator
flops between steps."""
import random
import sys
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
MAX_CYCLES = 400000
VLEN = 64
WORD_MASK = (1 << VLEN) - 1
# The step_end response is visible in cycle t, the step is in EX1 in t, EX2 in
# t + 1 and ENC in t + 2, where the datapath hands its entry to the write
# queue; the queue shows it in t + 3 (the spec's "three cycles later").
ENTRY_LATENCY = 2
# The pool shows a read's source and tag in its decode stage, one cycle before
# the read's response.
DEC_LEAD = 1
SRC_CMD = 5
# Responses of every other requester, the gather/scatter unit's included.
OTHER_SOURCES = (0, 1, 2, 3, 4, 6)
OPND_VS1, OPND_VS2, OPND_VD = 0, 1, 2
EXE = {model.OP_ADD: 0, model.OP_SUB: 1, model.OP_MUL: 2, model.OP_AXPY: 3, model.OP_DOT: 4}
ACC_BITS = 48
# Accumulator word as stored: 48 data bits below 7 Hsiao check bits.
ACC_CODE_BITS = 55
# Abort codes (err_e in iv_pkg).
ERR_UNCORRECTABLE, ERR_ACC_ECC = 5, 8

# Packed layouts from iv_pkg, MSB first in declaration order.
INFO_FIELDS = [("exe", 3), ("ew16", 1), ("scalar_form", 1), ("tag", 8), ("scalar", 32),
               ("vd_head", 13), ("vs1_head", 13), ("vs2_head", 13), ("nsteps", 13),
               ("last_lanes", 4)]
INFO_BITS = 101
TAG_FIELDS = [("chan", 3), ("opnd", 2), ("dest", 13), ("first", 1), ("last", 1), ("step_end", 1)]
RSP_FIELDS = [("valid", 1), ("src", 3), ("addr", 13), ("tag", 21), ("data", 64),
              ("codeword", 72), ("corrected", 1), ("uncorrectable", 1), ("syndrome", 8),
              ("stale", 1)]
ENTRY_FIELDS = [("write", 1), ("last", 1), ("aborted", 1), ("flags", 2), ("wr_inc", 13),
                ("chan", 3), ("addr", 13), ("codeword", 72)]

# Regions of the bench's virtual pool (the datapath never sees addresses
# except as the destination it echoes), far enough apart for 1024 steps.
VD_BASE, VS1_BASE, VS2_BASE, POOL_WORDS = 0, 2048, 4096, 8192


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


def lanes_of(ew):
    return VLEN // ew


def random_element(rng, ew, extreme_rate=0.3):
    low, high = -(1 << (ew - 1)), (1 << (ew - 1)) - 1
    if rng.random() < extreme_rate:
        return rng.choice([low, high, low + 1, high - 1, -1, 0, 1])
    return rng.randint(low, high)


class Job:
    """One command on one channel: its operands, its response stream and the
    entries the model predicts."""

    def __init__(self, rng, chan, opcode, ew16, count, form="plain", poison=None,
                 elements=None, scalar=None, cut_after_poison=None, acc_upset=None):
        self.chan = chan
        # (step, bits): before `step` is delivered, `bits` bits of the
        # channel's stored accumulator are flipped (the step reads it).
        self.acc_upset = acc_upset
        ew = 16 if ew16 else 8
        lanes = lanes_of(ew)
        self.nsteps = -(-count // lanes)
        sf = int(form == "sf")
        same = form == "same"
        dot = opcode == model.OP_DOT
        vd_head = VD_BASE + rng.randrange(0, 1000)
        vs1_head = VS1_BASE + rng.randrange(0, 1000)
        vs2_head = vs1_head if same else VS2_BASE + rng.randrange(0, 1000)
        if scalar is None:
            scalar = rng.getrandbits(32)
            if rng.random() < 0.4:
                scalar = (scalar & ~((1 << ew) - 1)) | (random_element(rng, ew, 1.0) & ((1 << ew) - 1))
        self.cmd = model.encode(opcode=opcode, ew16=ew16, sf=sf, vd_head=vd_head,
                                vs1_head=vs1_head, vs2_head=vs2_head, tag=rng.getrandbits(8),
                                count=count, scalar=scalar)
        self.info = {"exe": EXE[opcode], "ew16": ew16, "scalar_form": sf,
                     "tag": model.decode(self.cmd).tag, "scalar": scalar, "vd_head": vd_head,
                     "vs1_head": vs1_head, "vs2_head": vs2_head, "nsteps": self.nsteps,
                     "last_lanes": count - (self.nsteps - 1) * lanes}
        # Operand registers: elements past the count are junk the datapath
        # must ignore (dot) or replace by the old destination (element-wise).
        pool = [0] * POOL_WORDS
        total = self.nsteps * lanes
        if elements is None:
            vs1_values = [random_element(rng, ew) for _ in range(total)]
            vs2_values = [random_element(rng, ew) for _ in range(total)]
        else:
            vs1_values, vs2_values = (list(values) + [random_element(rng, ew, 1.0)
                                                      for _ in range(total - len(values))]
                                      for values in elements)
        if same:
            vs2_values = vs1_values
        for step, word in enumerate(model.pack_elements(vs1_values, ew)):
            pool[vs1_head + step] = word
        if not same:
            for step, word in enumerate(model.pack_elements(vs2_values, ew)):
                pool[vs2_head + step] = word
        for step in range(self.nsteps):
            pool[vd_head + step] = rng.getrandbits(VLEN)
        self.vs1_values = vs1_values[:count]
        self.vs2_values = vs2_values[:count]
        self.scalar_elem = model.to_signed(scalar, ew)
        writes, _ = model.execute(self.cmd, pool)
        self.writes = writes
        # Response stream, per the sequencer's read order.
        self.steps = []
        for step in range(self.nsteps):
            last = step == self.nsteps - 1
            reads = [(OPND_VS1, vs1_head + step)]
            if not sf and not same:
                reads.append((OPND_VS2, vs2_head + step))
            if not dot and last and self.info["last_lanes"] < lanes:
                reads.append((OPND_VD, vd_head + step))
            dest = vd_head if dot else vd_head + step
            responses = []
            for index, (opnd, addr) in enumerate(reads):
                tag = {"chan": chan, "opnd": opnd, "dest": dest, "first": int(step == 0),
                       "last": int(last), "step_end": int(index == len(reads) - 1)}
                data = pool[addr]
                responses.append({"valid": 1, "src": SRC_CMD, "addr": addr, "tag": pack(tag, TAG_FIELDS),
                                  "data": data, "codeword": hsiao.encode(data),
                                  "corrected": int(rng.random() < 0.05), "uncorrectable": 0,
                                  "syndrome": 0, "stale": int(rng.random() < 0.05)})
            self.steps.append(responses)
        self.poison = poison  # (step, read index) of an uncorrectable response
        if poison is not None:
            step, index = poison
            bad = self.steps[step][index]
            bad["uncorrectable"] = 1
            bad["corrected"] = 0
            bad["data"] = rng.getrandbits(VLEN)
            bad["syndrome"] = rng.getrandbits(8) | 1
        # The step that aborts the command: a poisoned operand, or an
        # uncorrectable (two-bit) accumulator read by the step.
        self.abort_step = None
        self.abort_code = None
        if poison is not None:
            self.abort_step, self.abort_code = poison[0], ERR_UNCORRECTABLE
        if acc_upset is not None and acc_upset[1] == 2:
            assert 0 < acc_upset[0] < self.nsteps and dot
            if self.abort_step is None or acc_upset[0] < self.abort_step:
                self.abort_step, self.abort_code = acc_upset[0], ERR_ACC_ECC
        if self.abort_step is not None and cut_after_poison is not None:
            self.steps = self.steps[:min(self.nsteps, self.abort_step + 1 + cut_after_poison)]

    def expected_entry(self, step):
        """The fields checked in the entry of one delivered step. The
        specification's write unit of an element-wise or dot command is one
        register (wr_inc 1) and they raise no sticky flag."""
        dot = self.info["exe"] == EXE[model.OP_DOT]
        last = step == self.nsteps - 1
        if self.abort_step is not None and step >= self.abort_step:
            if step == self.abort_step:
                return {"write": 0, "last": 1, "aborted": 1, "flags": 0, "chan": self.chan}
            return {"write": 0, "last": 0, "flags": 0, "chan": self.chan}
        if dot and not last:
            return {"write": 0, "last": 0, "aborted": 0, "flags": 0, "chan": self.chan}
        addr, word = self.writes[0 if dot else step]
        return {"write": 1, "last": int(last), "aborted": 0, "flags": 0, "wr_inc": 1,
                "chan": self.chan, "addr": addr, "codeword": hsiao.encode(word)}


def numpy_check(job):
    """Independent check of the model's dot and axpy results with NumPy."""
    c = model.decode(job.cmd)
    ew = c.ew
    itype = np.int16 if c.ew16 else np.int8
    a = np.array(job.vs1_values, dtype=np.int64)
    b = np.array(job.vs2_values, dtype=np.int64)
    if c.opcode == model.OP_DOT:
        if c.sf:
            b = np.full_like(a, job.scalar_elem)
        total = int(np.dot(a, b))
        assert -(1 << (ACC_BITS - 1)) <= total < (1 << (ACC_BITS - 1))
        assert job.writes == [(c.vd_head, total & WORD_MASK)], "model and NumPy disagree on dot"
    elif c.opcode == model.OP_AXPY:
        result = (job.scalar_elem * a + b).astype(itype)
        got = model.unpack_elements([word for _, word in job.writes], ew, count=c.count)
        assert got == [int(x) for x in result], "model and NumPy disagree on axpy"


async def watchdog(dut):
    for _ in range(MAX_CYCLES):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: test still running after {MAX_CYCLES} cycles")


class DpBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.channels = int(dut.CHANNELS.value)
        self.info = [0] * self.channels
        self.cycle = 0
        self.expected = {}     # cycle -> expected entry
        self.aborts = []       # (chan, first cycle allowed, last cycle allowed)
        self.seen_aborts = []  # (cycle, chan, code)
        # Accumulator checks: expected and seen cycles of the count pulses.
        self.acc_expect = {"corr": [], "uncorr": []}
        self.acc_seen = {"corr": [], "uncorr": []}
        self.entries = 0
        self.decoding = {}     # the response whose tag is in the decode stage
        # Channels without a command in flight, from the given cycle on: their
        # information may change at any time (scramble_rate per cycle).
        self.quiet_from = {chan: 0 for chan in range(self.channels)}
        self.scramble_rate = 0.0
        self.scrambles = 0
        self.upsets = 0

    async def start(self):
        dut = self.dut
        # Reset is asserted before the first evaluation, so no edge of the
        # random initial state is ever seen out of reset.
        assert len(dut.sched_dp_info_i[0]) == INFO_BITS, "cmd_info_t layout differs from the bench"
        dut.rst_ni.value = Immediate(0)
        dut.pool_dp_rsp_i.value = 0
        dut.pool_dp_valid_dec_i.value = 0
        dut.pool_dp_src_dec_i.value = 0
        dut.pool_dp_tag_dec_i.value = 0
        for chan in range(self.channels):
            dut.sched_dp_info_i[chan].value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(watchdog(dut))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def filler(self):
        """An idle cycle or another requester's response (ignored)."""
        rng = self.rng
        if rng.random() < 0.5:
            return {"valid": 0, "src": rng.randrange(8), "tag": rng.getrandbits(21),
                    "data": rng.getrandbits(64), "uncorrectable": rng.randrange(2)}
        return {"valid": 1, "src": rng.choice(OTHER_SOURCES), "addr": rng.getrandbits(13),
                "tag": rng.getrandbits(21), "data": rng.getrandbits(64),
                "codeword": rng.getrandbits(72), "uncorrectable": int(rng.random() < 0.2),
                "corrected": rng.randrange(2)}

    async def cycle_step(self, response, info_update=None):
        """One cycle: check this cycle's outputs, then drive its inputs:
        `response` enters the decode stage (its valid, source and tag on the
        decode-stage ports) and the previous one is the response of this
        cycle, as the pool gives them."""
        dut = self.dut
        await ReadOnly()
        want = self.expected.pop(self.cycle, None)
        valid = int(dut.dp_wq_valid_o.value)
        if want is None:
            assert valid == 0, (
                f"cycle {self.cycle}: unexpected entry (expected at {sorted(self.expected)[:4]}) "
                f"{unpack(int(dut.dp_wq_entry_o.value), ENTRY_FIELDS)}")
        else:
            assert valid == 1, f"cycle {self.cycle}: missing entry, expected {want['label']}"
            got = unpack(int(dut.dp_wq_entry_o.value), ENTRY_FIELDS)
            for name, value in want.items():
                if name == "label":
                    continue
                assert got[name] == value, (
                    f"cycle {self.cycle}: entry {name} = {got[name]:#x}, expected {value:#x} "
                    f"({want['label']}); entry {got}")
            self.entries += 1
        if int(dut.dp_sched_abort_valid_o.value):
            self.seen_aborts.append((self.cycle, int(dut.dp_sched_abort_chan_o.value),
                                     int(dut.dp_sched_abort_code_o.value)))
        if int(dut.dp_fe_acc_corr_o.value):
            self.acc_seen["corr"].append(self.cycle)
        if int(dut.dp_fe_acc_uncorr_o.value):
            self.acc_seen["uncorr"].append(self.cycle)
        assert int(dut.tmr_mismatch_o.value) == 0, f"cycle {self.cycle}: TMR mismatch without an upset"
        await Timer(1, unit="ns")
        if info_update is not None:
            chan, info = info_update
            self.info[chan] = pack(info, INFO_FIELDS)
            dut.sched_dp_info_i[chan].value = self.info[chan]
            self.quiet_from[chan] = None
        elif self.rng.random() < self.scramble_rate:
            quiet = [chan for chan, start in self.quiet_from.items()
                     if start is not None and start <= self.cycle]
            if quiet:
                chan = self.rng.choice(quiet)
                self.info[chan] = self.rng.getrandbits(INFO_BITS)
                dut.sched_dp_info_i[chan].value = self.info[chan]
                self.scrambles += 1
        dut.pool_dp_rsp_i.value = pack(self.decoding, RSP_FIELDS)
        dut.pool_dp_valid_dec_i.value = response.get("valid", 0)
        dut.pool_dp_src_dec_i.value = response.get("src", 0)
        dut.pool_dp_tag_dec_i.value = response.get("tag", 0)
        self.decoding = response
        self.cycle += 1
        await FallingEdge(dut.clk_i)

    async def run(self, jobs, slice_range=(1, 16), gap_rate=0.25):
        """Feed the jobs (in order per channel) as interleaved slices and check
        every entry and abort. A channel's information holds from its job's
        start to the job's last response, as the scheduler's does."""
        rng = self.rng
        queues = {}
        for job in jobs:
            queues.setdefault(job.chan, []).append(job)
        ready_at = {chan: 0 for chan in queues}     # earliest cycle its next job may start
        started = {chan: None for chan in queues}   # (job, next step) in progress
        current = None
        slice_left = 0
        while any(queues.values()) or any(started.values()):
            if current is None or slice_left == 0 or started[current] is None:
                runnable = [chan for chan in queues
                            if started[chan] is not None
                            or (queues[chan] and ready_at[chan] <= self.cycle)]
                if not runnable:
                    await self.cycle_step(self.filler())
                    continue
                current = rng.choice(runnable)
                slice_left = rng.randint(*slice_range)
                if started[current] is None:
                    job = queues[current].pop(0)
                    started[current] = (job, 0)
                    # The scheduler exports the command's information when it
                    # starts, a few cycles before its first read returns.
                    await self.cycle_step(self.filler(), (current, job.info))
                    await self.cycle_step(self.filler())
            job, step = started[current]
            if job.acc_upset is not None and job.acc_upset[0] == step:
                await self.upset_accumulator(job)
            for response in job.steps[step]:
                while rng.random() < gap_rate:
                    await self.cycle_step(self.filler())
                await self.cycle_step(response)
            end_cycle = self.cycle - 1 + DEC_LEAD
            entry = job.expected_entry(step)
            entry["label"] = f"channel {job.chan} step {step} of {model.decode(job.cmd)}"
            assert end_cycle + ENTRY_LATENCY not in self.expected
            self.expected[end_cycle + ENTRY_LATENCY] = entry
            if step == job.abort_step:
                self.aborts.append((job.chan, end_cycle - len(job.steps[step]) + 1,
                                    end_cycle + ENTRY_LATENCY + 1, job.abort_code))
            if job.acc_upset is not None and job.acc_upset[0] == step:
                # Counted in EX2, the cycle after the step's last response.
                kind = "corr" if job.acc_upset[1] == 1 else "uncorr"
                self.acc_expect[kind].append(end_cycle + 1)
            step += 1
            slice_left -= 1
            if step == len(job.steps):
                started[current] = None
                self.quiet_from[current] = end_cycle + 1
                # The next command of a channel starts after this one retired.
                ready_at[current] = end_cycle + ENTRY_LATENCY + 2
            else:
                started[current] = (job, step)
        while self.expected:
            await self.cycle_step(self.filler())
        for _ in range(4):
            await self.cycle_step(self.filler())
        self.check_aborts()

    async def upset_accumulator(self, job):
        """Let the channel's previous step reach the accumulator store (EX1,
        EX2, ENC), then flip the job's number of distinct bits of the stored
        word, data or check bits."""
        for _ in range(ENTRY_LATENCY + 2):
            await self.cycle_step(self.filler())
        word = self.dut.acc_code_q[job.chan]
        bits = self.rng.sample(range(ACC_CODE_BITS), job.acc_upset[1])
        mask = sum(1 << bit for bit in bits)
        word.value = int(word.value) ^ mask
        self.upsets += 1

    def check_aborts(self):
        assert len(self.seen_aborts) == len(self.aborts), (
            f"{len(self.seen_aborts)} abort events for {len(self.aborts)} aborted commands: "
            f"seen {self.seen_aborts}, expected {self.aborts}")
        pending = list(self.aborts)
        for cycle, chan, code in self.seen_aborts:
            match = [a for a in pending if a[0] == chan and a[1] <= cycle <= a[2]]
            assert match, f"abort event for channel {chan} in cycle {cycle}, expected {pending}"
            assert code == match[0][3], (
                f"abort of channel {chan} in cycle {cycle} with code {code}, expected {match[0][3]}")
            pending.remove(match[0])
        self.aborts, self.seen_aborts = [], []
        for kind in ("corr", "uncorr"):
            assert self.acc_seen[kind] == self.acc_expect[kind], (
                f"accumulator {kind} pulses in cycles {self.acc_seen[kind][:8]}, expected "
                f"{self.acc_expect[kind][:8]}")
        self.acc_expect = {"corr": [], "uncorr": []}
        self.acc_seen = {"corr": [], "uncorr": []}


OPS = [model.OP_ADD, model.OP_SUB, model.OP_MUL, model.OP_AXPY, model.OP_DOT]


def forms_of(opcode):
    return ["plain", "same"] if opcode == model.OP_AXPY else ["plain", "sf", "same"]


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def every_operation(dut):
    """Every operation, both widths, plain, scalar and same-source forms, with
    random operands biased to the extremes, eight channels interleaved, and
    random information on the channels between commands."""
    rng = random.Random(1)
    bench = DpBench(dut, rng)
    await bench.start()
    jobs = []
    for _ in range(8):
        for opcode in OPS:
            for ew16 in (0, 1):
                for form in forms_of(opcode):
                    lanes = 4 if ew16 else 8
                    count = rng.choice([1, lanes, lanes + 1, rng.randint(1, 40 * lanes)])
                    job = Job(rng, rng.randrange(bench.channels), opcode, ew16, count, form)
                    numpy_check(job)
                    jobs.append(job)
    rng.shuffle(jobs)
    # Channels between commands show random information: only the decode-stage
    # tag's channel may be selected.
    bench.scramble_rate = 0.5
    await bench.run(jobs)
    assert bench.entries > 1000
    assert bench.scrambles > 1000, f"only {bench.scrambles} information changes between commands"


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def extremes_exhaustive(dut):
    """All pairs of the extreme values through every operation in one lane
    position each: wrap-around of add, sub, mul and axpy at both widths."""
    rng = random.Random(2)
    bench = DpBench(dut, rng)
    await bench.start()
    jobs = []
    for ew16 in (0, 1):
        ew = 16 if ew16 else 8
        low, high = -(1 << (ew - 1)), (1 << (ew - 1)) - 1
        corners = [low, low + 1, -1, 0, 1, high - 1, high]
        pairs = [(x, y) for x in corners for y in corners]
        first = [x for x, _ in pairs]
        second = [y for _, y in pairs]
        for opcode in OPS:
            for scalar in (low, high, -1, 1):
                job = Job(rng, rng.randrange(bench.channels), opcode, ew16, len(pairs), "plain",
                          elements=(first, second), scalar=scalar & 0xFFFF_FFFF)
                numpy_check(job)
                jobs.append(job)
            if opcode != model.OP_AXPY:
                for scalar in corners:
                    jobs.append(Job(rng, rng.randrange(bench.channels), opcode, ew16, len(pairs),
                                    "sf", elements=(first, second), scalar=scalar & 0xFFFF_FFFF))
    await bench.run(jobs)


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def tail_merge_every_length(dut):
    """Every partial last-register length for every element-wise operation:
    lanes past the count keep the old destination; dot ignores them."""
    rng = random.Random(3)
    bench = DpBench(dut, rng)
    await bench.start()
    jobs = []
    for opcode in OPS:
        for ew16 in (0, 1):
            lanes = 4 if ew16 else 8
            for last_lanes in range(1, lanes + 1):
                for form in forms_of(opcode):
                    for nsteps in (1, 3):
                        count = (nsteps - 1) * lanes + last_lanes
                        job = Job(rng, rng.randrange(bench.channels), opcode, ew16, count, form)
                        numpy_check(job)
                        jobs.append(job)
    await bench.run(jobs, slice_range=(1, 2))


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def dot_full_pool(dut):
    """Dot products over the whole pool against NumPy, worst-case operands
    included, with the 48-bit accumulator bound asserted from the spec."""
    rng = random.Random(4)
    bench = DpBench(dut, rng)
    await bench.start()
    # The spec's bound: the largest product is 2^30 and the pool holds at most
    # 1024 x 4 int16 elements (NREG up to 1024), so |sum| <= 2^42 < 2^47.
    largest_pool_elements = 1024 * (VLEN // 16)
    assert largest_pool_elements * (1 << 30) < (1 << (ACC_BITS - 1))
    assert 1024 * (VLEN // 8) * (1 << 14) < (1 << (ACC_BITS - 1))
    jobs = []
    for registers in (512, 1024):
        for ew16, low, high in ((1, -32768, 32767), (0, -128, 127)):
            count = registers * (4 if ew16 else 8)
            for first, second in ((low, low), (low, high), (high, high)):
                jobs.append(Job(rng, rng.randrange(bench.channels), model.OP_DOT, ew16, count,
                                "plain", elements=([first] * count, [second] * count)))
            # Same source: the square of the most negative value.
            jobs.append(Job(rng, rng.randrange(bench.channels), model.OP_DOT, ew16, count, "same",
                            elements=([low] * count, [low] * count)))
            jobs.append(Job(rng, rng.randrange(bench.channels), model.OP_DOT, ew16, count, "sf",
                            elements=([low] * count, [0] * count), scalar=low & 0xFFFF_FFFF))
            jobs.append(Job(rng, rng.randrange(bench.channels), model.OP_DOT, ew16, count, "plain"))
    for job in jobs:
        numpy_check(job)
        total = model.to_signed(job.writes[0][1], 64)
        assert abs(total) <= largest_pool_elements * (1 << 30)
    # The extreme sums really are extreme: 2^41 and 2^42 reached.
    sums = {model.to_signed(job.writes[0][1], 64) for job in jobs}
    assert (1 << 42) in sums and -(32768 * 32767 * 4096) in sums
    await bench.run(jobs, slice_range=(16, 16), gap_rate=0.05)


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def poisoned_steps(dut):
    """An uncorrectable operand turns its step into a retire marker without a
    write and raises one abort; later steps of that command write nothing;
    the next command of the channel runs normally."""
    rng = random.Random(5)
    bench = DpBench(dut, rng)
    await bench.start()
    jobs = []
    poisoned = 0
    for _ in range(160):
        opcode = rng.choice(OPS)
        ew16 = rng.randrange(2)
        lanes = 4 if ew16 else 8
        count = rng.randint(1, 24 * lanes)
        form = rng.choice(forms_of(opcode))
        chan = rng.randrange(bench.channels)
        if rng.random() < 0.6:
            nsteps = -(-count // lanes)
            step = rng.choice([0, nsteps - 1, rng.randrange(nsteps)])
            reads = 1 if form != "plain" else 2
            if opcode != model.OP_DOT and step == nsteps - 1 and count % lanes:
                reads += 1
            poison = (step, rng.randrange(reads))
            cut = rng.choice([None, 0, 1, 3])
            jobs.append(Job(rng, chan, opcode, ew16, count, form, poison=poison, cut_after_poison=cut))
            poisoned += 1
        else:
            jobs.append(Job(rng, chan, opcode, ew16, count, form))
    await bench.run(jobs)
    assert poisoned > 60


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def accumulator_upsets(dut):
    """Upsets of a stored partial accumulator, read by the next dot step: one
    bit (data or check) is corrected where the step reads it, counted once
    on dp_fe_acc_corr_o, and the result is exact (model and NumPy); two bits
    abort the command at that step before its write (marker entry, one
    abort with ACC_ECC, one dp_fe_acc_uncorr_o pulse, later steps dead), and
    the channel's next command runs normally. With a poisoned operand in the
    same step the abort is UNCORRECTABLE and the word is still counted.
    Clean commands of every operation run on the channels in between."""
    rng = random.Random(6)
    bench = DpBench(dut, rng)
    await bench.start()
    jobs = []
    singles = doubles = both = 0
    for index in range(150):
        chan = rng.randrange(bench.channels)
        ew16 = rng.randrange(2)
        lanes = 4 if ew16 else 8
        if index % 3 == 2:
            opcode = rng.choice(OPS)
            count = rng.randint(1, 12 * lanes)
            jobs.append(Job(rng, chan, opcode, ew16, count, rng.choice(forms_of(opcode))))
            continue
        count = rng.randint(lanes + 1, 24 * lanes)
        nsteps = -(-count // lanes)
        form = rng.choice(["plain", "sf", "same"])
        step = rng.choice([1, nsteps - 1, rng.randrange(1, nsteps)])
        bits = 1 if rng.random() < 0.55 else 2
        poison = None
        if bits == 2 and rng.random() < 0.2:
            poison = (step, rng.randrange(2 if form == "plain" else 1))
            both += 1
        job = Job(rng, chan, model.OP_DOT, ew16, count, form, poison=poison,
                  cut_after_poison=rng.choice([None, None, 0, 2]) if bits == 2 else None,
                  acc_upset=(step, bits))
        numpy_check(job)
        jobs.append(job)
        singles += bits == 1
        doubles += bits == 2
    await bench.run(jobs)
    assert bench.upsets == singles + doubles and singles > 30 and doubles > 30 and both > 3
