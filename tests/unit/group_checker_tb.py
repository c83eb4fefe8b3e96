"""cocotb tests of iv_group_checker against the reference model's check():
directed edges and thousands of random candidates with random windows,
active ranges and older reservations; decoded info and ranges of started
commands; window and lock registers; the pool-window query, which sees
active commands only; gather and scatter rules; candidates picked back to
back, each decoded in its pick cycle and checked in the next; the pick is
a one-hot over the FIFO heads, the other heads carrying different commands
so that a wrong select is caught. Plusarg
stimulus_seed offsets the seeds of the random tests, so that configurations
with the same parameters draw different candidates."""
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from model import iv_model as model  # noqa: E402

CLOCK_NS = 10
MAX_CYCLES = 200000
VLEN = 64
REG_BITS = 13
REG_SPACE = 1 << REG_BITS
COUNT_MAX = (1 << 24) - 1
CMD_BITS = 128

VERDICT = {0: "wait", 1: "start", 2: "reject"}  # chk_verdict_e
EXE = {model.OP_ADD: 0, model.OP_SUB: 1, model.OP_MUL: 2, model.OP_AXPY: 3,
       model.OP_DOT: 4, model.OP_GATHER: 5, model.OP_SCATTER: 6}  # exe_e

# Packed layouts from iv_pkg, MSB first in declaration order.
RANGE_FIELDS = [("valid", 1), ("head", 13), ("tail", 13)]
RANGE_BITS = 27
RANGES_ORDER = ["vd", "vs1", "vs2"]  # cmd_ranges_t, MSB first
RANGES_BITS = 3 * RANGE_BITS
INFO_FIELDS = [("exe", 3), ("ew16", 1), ("scalar_form", 1), ("tag", 8), ("scalar", 32),
               ("vd_head", 13), ("vs1_head", 13), ("vs2_head", 13), ("nsteps", 13),
               ("last_lanes", 4)]


def unpack(value, layout):
    """Packed struct value -> dict, fields MSB first."""
    fields = {}
    position = sum(width for _, width in layout)
    for name, width in layout:
        position -= width
        fields[name] = (value >> position) & ((1 << width) - 1)
    return fields


def pack_range(rng):
    if rng is None:
        return 0
    return (1 << 26) | ((rng[0] & 0x1FFF) << 13) | (rng[1] & 0x1FFF)


def pack_ranges(ranges):
    value = 0
    for name in RANGES_ORDER:
        value = (value << RANGE_BITS) | pack_range(ranges.get(name))
    return value


def unpack_ranges(value):
    out = {}
    for index, name in enumerate(RANGES_ORDER):
        shift = (2 - index) * RANGE_BITS
        fields = unpack((value >> shift) & ((1 << RANGE_BITS) - 1), RANGE_FIELDS)
        out[name] = (fields["head"], fields["tail"]) if fields["valid"] else None
    return out


def expected_info(cmd):
    """cmd_info_t of a started command, from the specification's definitions."""
    c = model.decode(cmd)
    lanes = VLEN // c.ew
    nsteps = -(-c.count // lanes)
    info = {"exe": EXE[c.opcode], "ew16": c.ew16, "scalar_form": c.sf, "tag": c.tag,
            "scalar": c.scalar, "vd_head": c.vd_head, "vs1_head": c.vs1_head,
            "vs2_head": c.vs2_head, "nsteps": nsteps}
    if c.count:
        info["last_lanes"] = c.count - (nsteps - 1) * lanes
    return info


async def watchdog(dut):
    for _ in range(MAX_CYCLES):
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"watchdog: test still running after {MAX_CYCLES} cycles")


def stimulus_seed_plusarg():
    """Offset of the random tests' seeds; a run that does not give it cannot
    be repeated."""
    value = cocotb.plusargs.get("stimulus_seed")
    if value is None or not str(value).isdigit():
        raise AssertionError(f"plusarg +stimulus_seed=<n> missing or malformed: {value!r}")
    return int(value)


class CheckerBench:
    def __init__(self, dut):
        self.dut = dut
        self.channels = int(dut.CHANNELS.value)
        self.nreg = int(dut.NREG.value)
        self.stimulus_seed = stimulus_seed_plusarg()
        self.windows = [{"rd": (0, self.nreg - 1), "wr": (0, self.nreg - 1)}
                        for _ in range(self.channels)]
        self.locks = 0
        self.stats = {}
        # The reservation input of the interface (channels holding a
        # reservation older than the candidate's), flattened by the wrapper.
        self.has_reserved = hasattr(dut, "sched_chk_reserved_i")

    async def start(self):
        dut = self.dut
        # Reset is asserted before the first evaluation, so no edge of the
        # random initial state is ever seen out of reset.
        dut.rst_ni.value = Immediate(0)
        dut.fifo_chk_head_flat_i.value = 0
        dut.sched_chk_pick_valid_i.value = 0
        dut.sched_chk_pick_onehot_i.value = 0
        dut.sched_chk_valid_i.value = 0
        dut.sched_chk_chan_i.value = 0
        dut.sched_chk_ecc_err_i.value = 0
        dut.sched_chk_active_i.value = 0
        if self.has_reserved:
            dut.sched_chk_reserved_i.value = 0
        dut.sched_chk_ranges_flat_i.value = 0
        dut.fe_chk_win_we_i.value = 0
        dut.fe_chk_win_chan_i.value = 0
        dut.fe_chk_win_sel_i.value = 0
        dut.fe_chk_win_base_i.value = 0
        dut.fe_chk_win_limit_i.value = 0
        dut.fe_chk_lock_set_i.value = 0
        dut.fe_chk_query_addr_i.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(watchdog(dut))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        await self.check_windows()

    def count(self, key):
        self.stats[key] = self.stats.get(key, 0) + 1

    async def write_window(self, chan, sel, base, limit):
        dut = self.dut
        dut.fe_chk_win_we_i.value = 1
        dut.fe_chk_win_chan_i.value = chan
        dut.fe_chk_win_sel_i.value = sel
        dut.fe_chk_win_base_i.value = base
        dut.fe_chk_win_limit_i.value = limit
        await RisingEdge(dut.clk_i)
        self.windows[chan]["wr" if sel else "rd"] = (base, limit)
        await FallingEdge(dut.clk_i)
        dut.fe_chk_win_we_i.value = 0

    async def set_lock(self, mask):
        dut = self.dut
        dut.fe_chk_lock_set_i.value = mask
        await RisingEdge(dut.clk_i)
        self.locks |= mask
        await FallingEdge(dut.clk_i)
        dut.fe_chk_lock_set_i.value = 0

    async def check_windows(self):
        dut = self.dut
        await ReadOnly()
        mask = (1 << REG_BITS) - 1
        flat = {name: int(getattr(dut, f"chk_fe_{name}_flat_o").value)
                for name in ("rd_base", "rd_limit", "wr_base", "wr_limit")}
        for chan in range(self.channels):
            shift = chan * REG_BITS
            got = {"rd": ((flat["rd_base"] >> shift) & mask, (flat["rd_limit"] >> shift) & mask),
                   "wr": ((flat["wr_base"] >> shift) & mask, (flat["wr_limit"] >> shift) & mask)}
            assert got == self.windows[chan], (
                f"channel {chan} windows {got}, expected {self.windows[chan]}")
        got_lock = int(dut.chk_fe_lock_o.value)
        assert got_lock == self.locks, f"lock bits {got_lock:#x}, expected {self.locks:#x}"
        assert int(dut.tmr_mismatch_o.value) == 0, "TMR mismatch without an upset"
        await FallingEdge(dut.clk_i)

    def model_check(self, cmd, chan, active, ecc_err=False, reserved=None):
        return model.check(cmd, chan, self.windows[chan], active, self.nreg, ecc_err,
                           reserved=reserved)

    def other_head(self, cmd):
        """A head of a channel that is not picked: a random command or the
        picked one with a few bits flipped, never the picked command itself."""
        while True:
            if random.random() < 0.5:
                head = random.getrandbits(CMD_BITS)
            else:
                head = cmd
                for _ in range(random.randint(1, 4)):
                    head ^= 1 << random.randrange(CMD_BITS)
            if head != cmd:
                return head

    def drive_heads(self, heads):
        flat = 0
        for chan, head in enumerate(heads):
            flat |= head << (chan * CMD_BITS)
        self.dut.fifo_chk_head_flat_i.value = flat

    def drive_pick(self, cmd, chan):
        """The scheduler's pick: channel `chan`, whose head `cmd` is registered
        as next cycle's candidate; the other heads differ from it."""
        heads = [cmd if other == chan else self.other_head(cmd) for other in range(self.channels)]
        self.drive_heads(heads)
        self.dut.sched_chk_pick_valid_i.value = 1
        self.dut.sched_chk_pick_onehot_i.value = 1 << chan

    def drive_no_pick(self):
        """No pick; the heads carry garbage and the one-hot names no channel or
        one at random, which must not matter."""
        self.drive_heads([random.getrandbits(CMD_BITS) for _ in range(self.channels)])
        self.dut.sched_chk_pick_valid_i.value = 0
        self.dut.sched_chk_pick_onehot_i.value = (
            0 if random.random() < 0.5 else 1 << random.randrange(self.channels))

    def drive_idle_check(self):
        """No candidate under check; the other inputs carry garbage."""
        dut = self.dut
        dut.sched_chk_valid_i.value = 0
        dut.sched_chk_chan_i.value = random.randrange(self.channels)
        dut.sched_chk_ecc_err_i.value = random.getrandbits(1)
        # A channel is never both active and reserved, valid or not.
        active = random.getrandbits(self.channels)
        dut.sched_chk_active_i.value = active
        if self.has_reserved:
            dut.sched_chk_reserved_i.value = random.getrandbits(self.channels) & ~active
        dut.sched_chk_ranges_flat_i.value = random.getrandbits(RANGES_BITS * self.channels)

    def drive_check(self, chan, active, ecc_err=False, query=None, reserved=None):
        """Check inputs of the candidate picked in the previous cycle; returns
        the query address driven."""
        dut = self.dut
        reserved = reserved or {}
        assert not set(active) & set(reserved), "bench: a channel both active and reserved"
        if reserved and not self.has_reserved:
            raise AssertionError("tb_group_checker has no sched_chk_reserved_i input: the "
                                 "reservation rule cannot be driven")
        active_mask = 0
        reserved_mask = 0
        flat = 0
        for other, ranges in active.items():
            active_mask |= 1 << other
            flat |= pack_ranges(ranges) << (other * RANGES_BITS)
        for other, ranges in reserved.items():
            reserved_mask |= 1 << other
            flat |= pack_ranges(ranges) << (other * RANGES_BITS)
        # Channels neither active nor reserved carry random stale ranges:
        # they must be ignored.
        for other in range(self.channels):
            if other not in active and other not in reserved:
                flat |= random.getrandbits(RANGES_BITS) << (other * RANGES_BITS)
        dut.sched_chk_valid_i.value = 1
        dut.sched_chk_chan_i.value = chan
        dut.sched_chk_ecc_err_i.value = int(ecc_err)
        dut.sched_chk_active_i.value = active_mask
        if self.has_reserved:
            dut.sched_chk_reserved_i.value = reserved_mask
        dut.sched_chk_ranges_flat_i.value = flat
        if query is None:
            query = random.randrange(REG_SPACE if random.random() < 0.1 else self.nreg)
        dut.fe_chk_query_addr_i.value = query
        return query

    def compare(self, cmd, chan, active, ecc_err, query, label, reserved):
        """Outputs of this cycle (read in the read-only phase) against the model."""
        dut = self.dut
        reserved = reserved or {}
        want_verdict, want_err = self.model_check(cmd, chan, active, ecc_err, reserved=reserved)
        got_verdict = VERDICT.get(int(dut.chk_sched_verdict_o.value), "invalid")
        got_err = int(dut.chk_sched_err_o.value)
        where = (f"{label} cmd={cmd:#034x} {model.decode(cmd)} chan={chan} ecc={int(ecc_err)} "
                 f"windows={self.windows[chan]} active={active} "
                 f"reserved={reserved}")
        assert (got_verdict, got_err) == (want_verdict, want_err), (
            f"verdict {got_verdict}/{got_err}, model {want_verdict}/{want_err}: {where}")
        self.count(f"{want_verdict}/{want_err}")
        if model.decode(cmd).opcode in (model.OP_GATHER, model.OP_SCATTER):
            self.count(f"gs {want_verdict}/{want_err}")
        if reserved and want_verdict == "wait" and self.model_check(
                cmd, chan, active, ecc_err)[0] == "start":
            self.count("wait on a reservation only")
        if want_verdict == "start":
            info = unpack(int(dut.chk_sched_info_o.value), INFO_FIELDS)
            want_info = expected_info(cmd)
            for name, value in want_info.items():
                assert info[name] == value, (
                    f"info.{name} = {info[name]}, expected {value}: {where}")
            got_ranges = unpack_ranges(int(dut.chk_sched_ranges_o.value))
            want_ranges = model.ranges(cmd, self.nreg)
            assert got_ranges == want_ranges, (
                f"ranges {got_ranges}, model {want_ranges}: {where}")
        # The pool-window query sees running commands only: a reservation
        # has not touched the pool yet.
        want_hit = any(rng is not None and rng[0] <= query <= rng[1]
                       for ranges in active.values() for rng in ranges.values())
        got_hit = int(dut.chk_fe_query_hit_o.value)
        assert got_hit == int(want_hit), (
            f"query hit {got_hit} for register {query}, expected {int(want_hit)}: active={active} "
            f"reserved={reserved}")
        self.count(f"query/{int(want_hit)}")
        if not want_hit and any(rng is not None and rng[0] <= query <= rng[1]
                                for ranges in reserved.values() for rng in ranges.values()):
            self.count("query in a reserved range only")
        return want_verdict, want_err

    async def evaluate(self, cmd, chan, active, ecc_err=False, query=None, label="",
                       reserved=None):
        """Pick one candidate (at a falling edge), check it in the next cycle
        and compare with the model.

        active: {chan: ranges dict} of active commands (inactive channels absent).
        reserved: {chan: ranges dict} of waiting channels whose reservation is
        older than the candidate's; a channel is active or reserved, not both.
        In the check cycle another head may be picked (garbage here): the
        verdict must come from the registered candidate alone.
        """
        dut = self.dut
        self.drive_pick(cmd, chan)
        self.drive_idle_check()
        await ReadOnly()
        assert VERDICT.get(int(dut.chk_sched_verdict_o.value)) == "wait", (
            f"{label}: verdict without a candidate under check")
        await FallingEdge(dut.clk_i)
        query = self.drive_check(chan, active, ecc_err, query, reserved)
        if random.random() < 0.5:
            self.drive_pick(random.getrandbits(CMD_BITS), random.randrange(self.channels))
        else:
            self.drive_no_pick()
        await ReadOnly()
        result = self.compare(cmd, chan, active, ecc_err, query, label, reserved)
        await FallingEdge(dut.clk_i)
        dut.sched_chk_valid_i.value = 0
        self.drive_no_pick()
        return result


# ---------------------------------------------------------------------------
# Stimulus
# ---------------------------------------------------------------------------
def lanes_of(ew16):
    return 4 if ew16 else 8


def count_for(nregs, ew16, rng, partial=None):
    """An element count covering exactly `nregs` registers."""
    lanes = lanes_of(ew16)
    if nregs <= 0:
        return 0
    last = rng.randint(1, lanes) if partial is None else (rng.randint(1, lanes - 1) if partial else lanes)
    return min(COUNT_MAX, (nregs - 1) * lanes + last)


def random_head(rng, nreg):
    pick = rng.random()
    if pick < 0.7:
        return rng.randrange(nreg)
    return rng.choice([0, nreg - 1, nreg, nreg + 1, REG_SPACE - 1, rng.randrange(nreg, REG_SPACE)])


def random_count(rng, nreg, ew16, head):
    pick = rng.random()
    if pick < 0.08:
        return 0
    if pick < 0.35:
        return rng.randint(1, 3 * lanes_of(ew16))
    if pick < 0.55:
        return count_for(rng.randint(1, max(1, nreg // 3)), ew16, rng)
    if pick < 0.65 and head < nreg:
        return count_for(nreg - head, ew16, rng)          # tail = NREG-1
    if pick < 0.75 and head < nreg:
        return count_for(nreg - head + 1, ew16, rng)      # tail = NREG
    if pick < 0.85:
        return count_for(REG_SPACE - head + rng.randint(0, 2), ew16, rng)  # 13-bit wrap
    return rng.randint(0, COUNT_MAX)


def random_command(rng, nreg):
    """A candidate of any shape, legal or not."""
    pick = rng.random()
    if pick < 0.7:
        opcode = rng.choice([1, 2, 3, 4, 5, 5])
    elif pick < 0.85:
        opcode = rng.choice([6, 7])
    else:
        opcode = rng.randrange(64)
    ew16 = rng.randrange(2)
    sf = int(rng.random() < 0.3)
    heads = [random_head(rng, nreg) for _ in range(3)]
    count = random_count(rng, nreg, ew16, max(h for h in heads if h < REG_SPACE))
    fields = dict(opcode=opcode, ew16=ew16, sf=sf, vd_head=heads[0], vs1_head=heads[1],
                  vs2_head=heads[2], tag=rng.getrandbits(8), count=count,
                  scalar=rng.getrandbits(32))
    if rng.random() < 0.06:
        fields["rsvd_lo"] = rng.getrandbits(9) or 1
    if rng.random() < 0.06:
        fields["rsvd_hi"] = rng.getrandbits(8) or 1
    return model.encode(**fields)


def laid_out_command(rng, nreg, opcode=None, shape=None):
    """A command whose groups fit the pool, with the intra-command overlap
    chosen: 'disjoint', 'same_vs1', 'same_vs2', 'same_sources', 'overlap_one'
    (vd shares one register with a source), 'adjacent' (vd just past a source)."""
    opcode = opcode or rng.choice([1, 2, 3, 4, 5])
    ew16 = rng.randrange(2)
    sf = int(opcode != model.OP_AXPY and rng.random() < 0.3)
    nregs = rng.randint(1, max(1, min(nreg // 4, 40 if rng.random() < 0.8 else nreg // 4)))
    shape = shape or rng.choice(["disjoint", "disjoint", "same_vs1", "same_vs2",
                                 "same_sources", "overlap_one", "adjacent", "overlap_one_below"])
    vd_len = 1 if opcode == model.OP_DOT else nregs
    slots = list(range(0, nreg - nregs + 1))
    vs1 = rng.choice(slots)
    vs2 = rng.choice(slots)
    vd = rng.randrange(0, nreg - vd_len + 1)
    if shape == "same_vs1":
        vd = vs1
    elif shape == "same_vs2":
        vd = vs2
    elif shape == "same_sources":
        vs2 = vs1
    elif shape == "overlap_one":
        vd = vs1 + nregs - 1
    elif shape == "overlap_one_below":
        vd = vs1 - vd_len + 1
    elif shape == "adjacent":
        vd = rng.choice([vs1 + nregs, vs1 - vd_len])
    vd = max(0, min(vd, nreg - vd_len))
    return model.encode(opcode=opcode, ew16=ew16, sf=sf, vd_head=vd, vs1_head=vs1,
                        vs2_head=vs2, tag=rng.getrandbits(8), count=count_for(nregs, ew16, rng),
                        scalar=rng.getrandbits(32))


def laid_out_gs(rng, nreg, opcode=None, shape=None):
    """A gather or scatter whose groups fit the pool, the overlap of vd with a
    source chosen: 'disjoint', 'same_vs1', 'same_vs2', 'touch_vs1' (vd shares
    one register with vs1), 'touch_vs2', 'adjacent', 'scalar_zero'."""
    opcode = opcode or rng.choice([model.OP_GATHER, model.OP_SCATTER])
    ew16 = rng.randrange(2)
    lanes = lanes_of(ew16)
    shape = shape or rng.choice(["disjoint", "disjoint", "disjoint", "same_vs1", "same_vs2",
                                 "touch_vs1", "touch_vs2", "adjacent", "scalar_zero"])
    limit = max(1, min(nreg // 6, 40))
    count = rng.randint(1, 4 * limit)              # index registers: ceil(count / 4)
    length = 0 if shape == "scalar_zero" else rng.randint(1, lanes * limit)
    count_regs = -(-count // lanes)
    index_regs = -(-count // 4)
    length_regs = -(-length // lanes)
    # Gather: vd holds count elements, vs1 the source length; scatter: vd holds
    # the destination length, vs1 count elements.
    vd_regs, vs1_regs = ((count_regs, length_regs) if opcode == model.OP_GATHER
                         else (length_regs, count_regs))
    vd_regs = max(vd_regs, 1)
    vs1_regs = max(vs1_regs, 1)
    vd = rng.randrange(0, nreg - vd_regs + 1)
    vs1 = rng.randrange(0, nreg - vs1_regs + 1)
    vs2 = rng.randrange(0, nreg - index_regs + 1)
    if shape == "same_vs1":
        vd = vs1
    elif shape == "same_vs2":
        vd = vs2
    elif shape == "touch_vs1":
        vd = rng.choice([vs1 + vs1_regs - 1, vs1 - vd_regs + 1])
    elif shape == "touch_vs2":
        vd = rng.choice([vs2 + index_regs - 1, vs2 - vd_regs + 1])
    elif shape == "adjacent":
        vd = rng.choice([vs1 + vs1_regs, vs1 - vd_regs, vs2 + index_regs, vs2 - vd_regs])
    vd = max(0, min(vd, nreg - vd_regs))
    return model.encode(opcode=opcode, ew16=ew16, sf=0, vd_head=vd, vs1_head=vs1, vs2_head=vs2,
                        tag=rng.getrandbits(8), count=count, scalar=length)


def random_active(rng, bench, candidate, chan):
    """Active commands of other channels: unrelated, or placed against the
    candidate's ranges (exact, one-register and adjacent overlaps)."""
    active = {}
    cand = model.ranges(candidate, bench.nreg)
    cand_used = [r for r in cand.values() if r is not None and r[1] < bench.nreg]
    for other in range(bench.channels):
        if other == chan and rng.random() > 0.05:
            continue  # the candidate's own channel is normally not active
        if rng.random() < 0.5:
            continue
        if rng.random() < 0.3:
            ranges = model.ranges(laid_out_gs(rng, bench.nreg, shape="disjoint"), bench.nreg)
        else:
            ranges = model.ranges(laid_out_command(rng, bench.nreg, shape="disjoint"), bench.nreg)
        if cand_used and rng.random() < 0.6:
            target = rng.choice(cand_used)
            name = rng.choice(["vd", "vs1", "vs2"])
            length = rng.randint(1, 8)
            edge = rng.choice(["exact", "tail", "head", "past_tail", "before_head", "inside"])
            if edge == "exact":
                placed = target
            elif edge == "tail":
                placed = (target[1], target[1] + length - 1)
            elif edge == "head":
                placed = (target[0] - length + 1, target[0])
            elif edge == "past_tail":
                placed = (target[1] + 1, target[1] + length)
            elif edge == "before_head":
                placed = (target[0] - length, target[0] - 1)
            else:
                placed = (target[0], target[0])
            if 0 <= placed[0] <= placed[1] < bench.nreg:
                ranges = dict(ranges)
                ranges[name] = placed
        if rng.random() < 0.2:
            ranges = dict(ranges)
            ranges[rng.choice(["vs1", "vs2"])] = None  # scalar form: vs2 unused
        active[other] = ranges
    return active


def random_window(rng, nreg, around=None):
    pick = rng.random()
    if around is not None:
        base = around[0] + rng.choice([0, 0, -1, 1])
        limit = around[1] + rng.choice([0, 0, -1, 1])
        return (max(0, min(base, REG_SPACE - 1)), max(0, min(limit, REG_SPACE - 1)))
    if pick < 0.8:
        return (0, nreg - 1)
    if pick < 0.9:
        low, high = sorted(rng.randrange(nreg) for _ in range(2))
        return (low, high)
    if pick < 0.95:
        return (rng.randrange(1, nreg), rng.randrange(0, nreg) // 2)  # often empty
    return (rng.randrange(REG_SPACE), rng.randrange(REG_SPACE))


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def directed_edges(dut):
    """Named edge cases of every rule, each against the model."""
    bench = CheckerBench(dut)
    await bench.start()
    random.seed(1)
    nreg = bench.nreg
    full = {"rd": (0, nreg - 1), "wr": (0, nreg - 1)}
    assert bench.windows[0] == full

    def cmd(**fields):
        base = dict(opcode=model.OP_ADD, ew16=0, sf=0, vd_head=0, vs1_head=nreg // 2,
                    vs2_head=3 * nreg // 4, tag=0x5A, count=8, scalar=0x1234_5678)
        base.update(fields)
        return model.encode(**base)

    cases = []
    # Rule order: CMD_ECC first, then ILLEGAL.
    cases.append(("ecc beats illegal", cmd(opcode=0), True))
    cases.append(("ecc on legal", cmd(), True))
    for opcode in [0, 8, 9, 31, 63, model.OP_GATHER, model.OP_SCATTER]:
        cases.append((f"illegal opcode {opcode}", cmd(opcode=opcode), False))
    for bit in range(9):
        cases.append((f"rsvd_lo bit {bit}", cmd(rsvd_lo=1 << bit), False))
    for bit in range(8):
        cases.append((f"rsvd_hi bit {bit}", cmd(rsvd_hi=1 << bit), False))
    for opcode in [model.OP_AXPY, model.OP_GATHER, model.OP_SCATTER]:
        cases.append((f"sf on opcode {opcode}", cmd(opcode=opcode, sf=1), False))
    # Scalar forms: vs2 unused, so an out-of-pool vs2_head does not matter.
    for opcode in [model.OP_ADD, model.OP_SUB, model.OP_MUL, model.OP_DOT]:
        cases.append((f"sf {opcode} vs2 past pool", cmd(opcode=opcode, sf=1, vs2_head=REG_SPACE - 1), False))
        cases.append((f"no sf {opcode} vs2 past pool", cmd(opcode=opcode, vs2_head=REG_SPACE - 1), False))
    # Zero counts have no ranges: even wild heads start.
    for opcode in [1, 2, 3, 4, 5]:
        cases.append((f"zero count {opcode}", cmd(opcode=opcode, count=0, vd_head=REG_SPACE - 1,
                                                  vs1_head=REG_SPACE - 1, vs2_head=nreg), False))
    # Head 0 and tail NREG-1 / NREG on each operand, both widths.
    for ew16 in (0, 1):
        lanes = lanes_of(ew16)
        for operand in ("vd_head", "vs1_head", "vs2_head"):
            others = {"vd_head": 0, "vs1_head": 0, "vs2_head": 0}
            others.update({name: nreg // 2 - 1 for name in others if name != operand})
            # One register each, operand at the last register / past the pool.
            for head, label in [(0, "head 0"), (nreg - 1, "tail NREG-1"), (nreg, "head NREG"),
                                (REG_SPACE - 1, "head 8191")]:
                fields = dict(others)
                fields[operand] = head
                fields["vd_head"] = fields["vd_head"] if operand == "vd_head" else 1
                cases.append((f"{label} {operand} ew16={ew16}",
                              cmd(ew16=ew16, count=lanes, **fields), False))
        # Groups ending exactly at NREG-1 and one past it, partial and whole.
        for nregs_extra, label in [(0, "tail NREG-1"), (1, "tail NREG")]:
            for partial in (False, True):
                head = nreg // 2
                count = count_for(nreg - head + nregs_extra, ew16, random.Random(2), partial)
                cases.append((f"vd {label} partial={partial} ew16={ew16}",
                              cmd(ew16=ew16, vd_head=head, vs1_head=0, vs2_head=0, count=count), False))
                cases.append((f"vs1 {label} partial={partial} ew16={ew16}",
                              cmd(ew16=ew16, vd_head=0, vs1_head=head, vs2_head=head, count=count), False))
        # Counts whose tail wraps 13 bits, and the largest count.
        for count in [count_for(REG_SPACE, ew16, random.Random(3)), COUNT_MAX,
                      count_for(REG_SPACE - 5 + 1, ew16, random.Random(4)), lanes * REG_SPACE]:
            cases.append((f"wrap count {count} ew16={ew16}",
                          cmd(ew16=ew16, vd_head=5, vs1_head=5, vs2_head=5, count=count), False))
            cases.append((f"wrap count {count} ew16={ew16} DOT",
                          cmd(opcode=model.OP_DOT, ew16=ew16, vd_head=5, vs1_head=5, vs2_head=5,
                              count=count), False))
    # Intra-command overlap: same head passes, one register apart fails.
    for opcode in [1, 2, 3, 4, 5]:
        for shift, label in [(0, "same head"), (1, "vd one up"), (-1, "vd one down"),
                             (7, "vd at vs1 tail"), (8, "vd past vs1 tail"), (-8, "vd ends before vs1"),
                             (-7, "vd ends at vs1 head")]:
            base = 100 % nreg
            cases.append((f"overlap {label} op {opcode}",
                          cmd(opcode=opcode, count=64, vs1_head=base, vs2_head=base + 40,
                              vd_head=base + shift), False))
            cases.append((f"overlap vs2 {label} op {opcode}",
                          cmd(opcode=opcode, count=64, vs1_head=base + 40, vs2_head=base,
                              vd_head=base + shift), False))
        cases.append((f"same sources op {opcode}",
                      cmd(opcode=opcode, count=64, vs1_head=10, vs2_head=10, vd_head=10), False))
        cases.append((f"same sources vd one up op {opcode}",
                      cmd(opcode=opcode, count=64, vs1_head=10, vs2_head=10, vd_head=11), False))
    for label, case_cmd, ecc in cases:
        await bench.evaluate(case_cmd, chan=0, active={}, ecc_err=ecc, label=label)

    # Windows: exact fit passes, one register outside fails, for each operand.
    chan = min(2, bench.channels - 1)
    base_cmd = dict(opcode=model.OP_ADD, count=16 * 8, vd_head=40, vs1_head=100, vs2_head=200)
    vd, vs1, vs2 = (40, 55), (100, 115), (200, 215)
    window_cases = [
        ("exact", (100, 215), (40, 55)),
        ("rd base one high", (101, 215), (40, 55)),
        ("rd limit one low", (100, 214), (40, 55)),
        ("wr base one high", (100, 215), (41, 55)),
        ("wr limit one low", (100, 215), (40, 54)),
        ("vd in rd only", (0, 300), (100, 215)),
        ("empty rd", (300, 0), (0, nreg - 1)),
        ("empty wr", (0, nreg - 1), (56, 40)),
        ("wide", (0, REG_SPACE - 1), (0, REG_SPACE - 1)),
    ]
    for label, rd, wr in window_cases:
        await bench.write_window(chan, 0, *rd)
        await bench.write_window(chan, 1, *wr)
        await bench.check_windows()
        await bench.evaluate(model.encode(**base_cmd), chan, {}, label=f"window {label}")
        await bench.evaluate(model.encode(**dict(base_cmd, sf=1, vs2_head=REG_SPACE - 1)), chan, {},
                             label=f"window {label} sf")
        await bench.evaluate(model.encode(**dict(base_cmd, opcode=model.OP_DOT, vd_head=55)), chan, {},
                             label=f"window {label} dot")
        await bench.evaluate(model.encode(**dict(base_cmd, count=0)), chan, {},
                             label=f"window {label} zero count")
        # Another channel's windows do not apply to this candidate.
        await bench.evaluate(model.encode(**base_cmd), (chan + 1) % bench.channels, {},
                             label=f"window {label} other channel")
    await bench.write_window(chan, 0, 0, nreg - 1)
    await bench.write_window(chan, 1, 0, nreg - 1)

    # Hazards against one active command of another channel, at every edge.
    other = (chan + 1) % bench.channels
    cand = model.encode(**base_cmd)
    for name, target in [("vd", vd), ("vs1", vs1), ("vs2", vs2)]:
        for other_name in ("vd", "vs1", "vs2"):
            for label, placed in [("exact", target), ("touch tail", (target[1], target[1] + 3)),
                                  ("touch head", (target[0] - 3, target[0])),
                                  ("past tail", (target[1] + 1, target[1] + 4)),
                                  ("before head", (target[0] - 4, target[0] - 1)),
                                  ("cover", (target[0] - 1, target[1] + 1))]:
                ranges = {"vd": (400 % nreg, 400 % nreg), "vs1": None, "vs2": None}
                ranges[other_name] = placed
                if other_name != "vd":
                    ranges["vd"] = (nreg - 1, nreg - 1)
                await bench.evaluate(cand, chan, {other: ranges},
                                     label=f"hazard cand {name} vs active {other_name} {label}")
                # The same ranges on the candidate's own channel are ignored.
                await bench.evaluate(cand, chan, {chan: ranges},
                                     label=f"own channel {name} vs {other_name} {label}")
    # A waiting candidate against several actives, one conflicting.
    many = {c: {"vd": (nreg - 1 - c, nreg - 1 - c), "vs1": None, "vs2": None}
            for c in range(bench.channels) if c != chan}
    await bench.evaluate(cand, chan, many, label="many actives, no conflict")
    if bench.channels > 2:
        many[other] = {"vd": (vs2[1], vs2[1]), "vs1": None, "vs2": None}
        await bench.evaluate(cand, chan, many, label="many actives, one conflict")
    # Rejections take precedence over hazards.
    await bench.evaluate(model.encode(**dict(base_cmd, vd_head=101)), chan,
                         {other: {"vd": vs1, "vs1": None, "vs2": None}}, label="overlap beats hazard")
    await bench.evaluate(model.encode(**dict(base_cmd, rsvd_hi=1)), chan,
                         {other: {"vd": vs1, "vs1": None, "vs2": None}}, label="illegal beats hazard")
    for key in ("start/0", "wait/0", "reject/1", "reject/2", "reject/3", "reject/4", "reject/6"):
        assert bench.stats.get(key, 0) > 0, f"directed cases never produced {key}: {bench.stats}"
    dut._log.info(f"directed verdicts: {bench.stats}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def random_candidates(dut):
    """Random candidates, windows and active ranges against the model."""
    bench = CheckerBench(dut)
    await bench.start()
    rng = random.Random(7 + bench.nreg + bench.channels + bench.stimulus_seed)
    random.seed(8 + bench.stimulus_seed)
    cases = 12000
    for index in range(cases):
        if index % 200 == 0:
            for chan in range(bench.channels):
                for sel in (0, 1):
                    await bench.write_window(chan, sel, *random_window(rng, bench.nreg))
            await bench.check_windows()
        chan = rng.randrange(bench.channels)
        pick = rng.random()
        if pick < 0.35:
            candidate = laid_out_command(rng, bench.nreg)
        elif pick < 0.5:
            candidate = laid_out_gs(rng, bench.nreg)
        else:
            candidate = random_command(rng, bench.nreg)
        saved_windows = None
        cand = model.ranges(candidate, bench.nreg)
        if rng.random() < 0.06 and cand["vd"] is not None:
            # Windows cut at the candidate's own ranges, exact or one off.
            saved_windows = dict(bench.windows[chan])
            sources = [r for r in (cand["vs1"], cand["vs2"]) if r is not None]
            span = (min(r[0] for r in sources), max(r[1] for r in sources))
            await bench.write_window(chan, 0, *random_window(rng, bench.nreg, span))
            await bench.write_window(chan, 1, *random_window(rng, bench.nreg, cand["vd"]))
        active = random_active(rng, bench, candidate, chan)
        query = None
        used = [r for ranges in active.values() for r in ranges.values() if r is not None]
        if used and rng.random() < 0.5:
            target = rng.choice(used)
            query = max(0, min(REG_SPACE - 1, rng.choice([target[0], target[1], target[0] - 1,
                                                          target[1] + 1])))
        await bench.evaluate(candidate, chan, active, ecc_err=rng.random() < 0.02, query=query,
                             label=f"random case {index}")
        if saved_windows is not None:
            await bench.write_window(chan, 0, *saved_windows["rd"])
            await bench.write_window(chan, 1, *saved_windows["wr"])
    dut._log.info(f"random verdicts: {bench.stats}")
    minimum = {"start/0": 500, "wait/0": 500, "reject/1": 300, "reject/2": 300, "reject/3": 100,
               "reject/4": 100, "reject/6": 50, "query/1": 1000}
    minimum.update({"gs start/0": 100, "gs wait/0": 100, "gs reject/2": 100,
                    "gs reject/3": 20, "gs reject/4": 100})
    for key, least in minimum.items():
        assert bench.stats.get(key, 0) >= least, (
            f"random cases produced {key} only {bench.stats.get(key, 0)} times (want {least}): {bench.stats}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def windows_and_locks(dut):
    """Window registers reset to the whole pool, follow every write (the
    checker writes whatever the lock; the front end refuses locked writes),
    and lock bits set by pulses and never clear."""
    bench = CheckerBench(dut)
    await bench.start()
    rng = random.Random(11 + bench.stimulus_seed)
    for _ in range(300):
        chan = rng.randrange(bench.channels)
        action = rng.random()
        if action < 0.7:
            await bench.write_window(chan, rng.randrange(2), rng.randrange(REG_SPACE),
                                     rng.randrange(REG_SPACE))
        elif action < 0.85:
            await bench.set_lock(1 << chan if rng.random() < 0.8 else rng.getrandbits(bench.channels))
        else:
            await bench.set_lock(0)
        await bench.check_windows()
    await bench.set_lock((1 << bench.channels) - 1)
    for _ in range(50):
        await bench.write_window(rng.randrange(bench.channels), rng.randrange(2),
                                 rng.randrange(bench.nreg), rng.randrange(bench.nreg))
        await bench.check_windows()
    # Reset clears the lock bits and restores the whole-pool windows.
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench.windows = [{"rd": (0, bench.nreg - 1), "wr": (0, bench.nreg - 1)}
                     for _ in range(bench.channels)]
    bench.locks = 0
    await FallingEdge(dut.clk_i)
    await bench.check_windows()


def random_reserved(rng, bench, candidate, chan, active):
    """Reservations of waiting channels (neither the candidate's nor an active
    one): unrelated ranges, or placed against the candidate's ranges."""
    reserved = {}
    free = [other for other in range(bench.channels) if other != chan and other not in active]
    for other in free:
        if rng.random() < 0.5:
            continue
        placed = random_active(rng, bench, candidate, chan)
        ranges = placed.get(other) or model.ranges(laid_out_command(rng, bench.nreg), bench.nreg)
        reserved[other] = ranges
    return reserved


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def reserved_ranges(dut):
    """Older reservations hold a candidate back like active commands (a
    source on a reserved vd, a vd on any reserved range), never decide a
    rejection, and stay out of the pool-window query; random masks and ranges
    against the model."""
    bench = CheckerBench(dut)
    assert bench.has_reserved, ("tb_group_checker has no sched_chk_reserved_i input: the "
                                "reservation rule cannot be tested")
    await bench.start()
    random.seed(21)
    nreg = bench.nreg
    chan = min(2, bench.channels - 1)
    other = (chan + 1) % bench.channels
    base_cmd = dict(opcode=model.OP_ADD, count=16 * 8, vd_head=40, vs1_head=100, vs2_head=200)
    cand = model.encode(**base_cmd)
    vd, vs1, vs2 = (40, 55), (100, 115), (200, 215)
    # One reservation at every edge of every candidate range, each reserved
    # operand: the same verdict as if it were active, and no query hit.
    for target in (vd, vs1, vs2):
        for other_name in ("vd", "vs1", "vs2"):
            for label, placed in [("exact", target), ("touch tail", (target[1], target[1] + 3)),
                                  ("touch head", (target[0] - 3, target[0])),
                                  ("past tail", (target[1] + 1, target[1] + 4)),
                                  ("before head", (target[0] - 4, target[0] - 1)),
                                  ("cover", (target[0] - 1, target[1] + 1))]:
                ranges = {"vd": (400 % nreg, 400 % nreg), "vs1": None, "vs2": None}
                ranges[other_name] = placed
                if other_name != "vd":
                    ranges["vd"] = (nreg - 1, nreg - 1)
                for query in (placed[0], placed[1]):
                    await bench.evaluate(cand, chan, {}, reserved={other: ranges}, query=query,
                                         label=f"reserved {other_name} {label} vs {target}")
    # Rejections come first: a reservation never turns a rejection into WAIT.
    for bad, err in ((dict(base_cmd, vd_head=101), "overlap"), (dict(base_cmd, rsvd_hi=1), "illegal"),
                     (dict(base_cmd, vd_head=nreg - 1), "range")):
        await bench.evaluate(model.encode(**bad), chan, {},
                             reserved={other: {"vd": vs1, "vs1": vd, "vs2": None}},
                             label=f"{err} beats a reservation")
    # A reservation and an active command side by side; only the active one
    # answers the query.
    if bench.channels > 2:
        third = (chan + 2) % bench.channels
        for query in (vs1[0], nreg - 2):
            await bench.evaluate(cand, chan, {third: {"vd": (nreg - 2, nreg - 2), "vs1": None,
                                                      "vs2": None}},
                                 reserved={other: {"vd": vs1, "vs1": None, "vs2": None}},
                                 query=query, label="reserved and active")
    # Every channel but the candidate reserved, none conflicting: start.
    many = {c: {"vd": (nreg - 1 - c, nreg - 1 - c), "vs1": (nreg - 20, nreg - 12), "vs2": None}
            for c in range(bench.channels) if c != chan}
    await bench.evaluate(cand, chan, {}, reserved=many, query=nreg - 1,
                         label="all others reserved, no conflict")
    assert bench.stats.get("wait on a reservation only", 0) > 20, bench.stats
    assert bench.stats.get("query in a reserved range only", 0) > 20, bench.stats
    dut._log.info(f"directed reservation verdicts: {bench.stats}")

    # Random candidates with random active and reserved sets.
    rng = random.Random(31 + bench.nreg + bench.channels + bench.stimulus_seed)
    bench.stats = {}
    for index in range(6000):
        if index % 500 == 0:
            for window_chan in range(bench.channels):
                for sel in (0, 1):
                    await bench.write_window(window_chan, sel, *random_window(rng, bench.nreg))
            await bench.check_windows()
        cand_chan = rng.randrange(bench.channels)
        if rng.random() < 0.6:
            candidate = laid_out_command(rng, bench.nreg)
        else:
            candidate = random_command(rng, bench.nreg)
        active = random_active(rng, bench, candidate, cand_chan)
        active.pop(cand_chan, None)
        if rng.random() < 0.3:
            active = {}
        reserved = random_reserved(rng, bench, candidate, cand_chan, active)
        query = None
        used = [r for ranges in list(active.values()) + list(reserved.values())
                for r in ranges.values() if r is not None]
        if used and rng.random() < 0.6:
            target = rng.choice(used)
            query = max(0, min(REG_SPACE - 1, rng.choice([target[0], target[1], target[0] - 1,
                                                          target[1] + 1])))
        await bench.evaluate(candidate, cand_chan, active, ecc_err=rng.random() < 0.02,
                             query=query, reserved=reserved, label=f"random reserved case {index}")
    dut._log.info(f"random reservation verdicts: {bench.stats}")
    minimum = {"start/0": 150, "wait/0": 500, "wait on a reservation only": 200,
               "query in a reserved range only": 200, "query/1": 300}
    for key, least in minimum.items():
        assert bench.stats.get(key, 0) >= least, (
            f"random cases produced {key} only {bench.stats.get(key, 0)} times (want {least}): "
            f"{bench.stats}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def gather_scatter_rules(dut):
    """GATHER and SCATTER: every start rule on their own ranges (vd count x
    EW, vs1 s elements, vs2 count x 16-bit indices for gather; vd s elements,
    vs1 count x EW for scatter): s = 0 drops that range, s up to 2^32 - 1, tails at NREG - 1 and
    NREG, 13-bit wrap, windows, vd overlapping neither source (same head
    included), and hazards both ways against running and reserved
    gather/scatter ranges."""
    bench = CheckerBench(dut)
    await bench.start()
    random.seed(41)
    nreg = bench.nreg
    chan = min(1, bench.channels - 1)
    other = (chan + 1) % bench.channels

    def gs(opcode, **fields):
        base = dict(opcode=opcode, ew16=0, sf=0, vd_head=10, vs1_head=100, vs2_head=200,
                    tag=0x3C, count=32, scalar=64)
        base.update(fields)
        return model.encode(**base)

    cases = []
    for opcode in (model.OP_GATHER, model.OP_SCATTER):
        name = model.OP_NAMES[opcode]
        # The operand sized by s (gather vs1, scatter vd) and the other one
        # sized by the count with EW.
        sized_by_s = "vs1_head" if opcode == model.OP_GATHER else "vd_head"
        sized_by_count = "vd_head" if opcode == model.OP_GATHER else "vs1_head"
        for ew16 in (0, 1):
            lanes = lanes_of(ew16)
            cases.append((f"{name} ew16={ew16} plain", gs(opcode, ew16=ew16)))
            cases.append((f"{name} ew16={ew16} partial", gs(opcode, ew16=ew16, count=29, scalar=61)))
            # s = 0: no range for that operand, whatever its head.
            for head in (0, 10, 100, nreg - 1, nreg, REG_SPACE - 1):
                cases.append((f"{name} ew16={ew16} s=0 head {head}",
                              gs(opcode, ew16=ew16, scalar=0, **{sized_by_s: head})))
            # The s-sized range: tail at NREG - 1, at NREG, 13-bit wraps, s huge.
            head = nreg - 8
            for length, label in [(8 * lanes, "tail NREG-1"), (8 * lanes - 1, "tail NREG-1 partial"),
                                  (8 * lanes + 1, "tail NREG"), ((1 << 32) - 1, "s max"),
                                  (1 << 31, "s 2^31"), (lanes * REG_SPACE, "s 13-bit wrap"),
                                  (lanes * (REG_SPACE - head), "s wraps to register 0"),
                                  (lanes * (REG_SPACE - head) + 1, "s wraps past register 0")]:
                fields = {sized_by_s: head, sized_by_count: 0, "vs2_head": 300 % nreg}
                cases.append((f"{name} ew16={ew16} {label}",
                              gs(opcode, ew16=ew16, scalar=length, **fields)))
            # The index range, four indices a register: tails at NREG - 1 and
            # NREG, and counts that wrap 13 bits.
            for count, label in [(4 * 16, "16 registers"), (4 * 16 + 1, "17 registers"),
                                 (COUNT_MAX, "count max"), (4 * REG_SPACE, "13-bit wrap"),
                                 (4 * (REG_SPACE - (nreg - 16)), "wraps to register 0")]:
                fields = {"vs2_head": nreg - 16, sized_by_count: 0, sized_by_s: nreg // 2}
                cases.append((f"{name} ew16={ew16} index {label} from NREG-16",
                              gs(opcode, ew16=ew16, count=count, scalar=8, **fields)))
            # The count-sized range with EW: tail at NREG - 1 and NREG.
            for count, label in [(16 * lanes, "tail NREG-1"), (16 * lanes + 1, "tail NREG")]:
                fields = {sized_by_count: nreg - 16, "vs2_head": 0, sized_by_s: 300 % nreg}
                cases.append((f"{name} ew16={ew16} count {label}",
                              gs(opcode, ew16=ew16, count=count, scalar=4, **fields)))
            # Overlap: vd against vs1 and vs2 at every edge; a shared head
            # fails too, unlike the element-wise in-place rule.
            count, length = 32, 64
            count_regs = -(-count // lanes)
            length_regs = -(-length // lanes)
            vd_regs = count_regs if opcode == model.OP_GATHER else length_regs
            vs1_regs = length_regs if opcode == model.OP_GATHER else count_regs
            for src, src_regs in (("vs1", vs1_regs), ("vs2", -(-count // 4))):
                src_head = 100
                for vd_head, label in [(src_head, "same head"), (src_head + src_regs - 1, "vd at src tail"),
                                       (src_head + src_regs, "vd past src tail"),
                                       (src_head - vd_regs + 1, "vd ends at src head"),
                                       (src_head - vd_regs, "vd ends before src"),
                                       (src_head + 1, "vd inside src")]:
                    fields = {"vd_head": vd_head, "vs1_head": 300, "vs2_head": 400 % nreg}
                    fields[f"{src}_head"] = src_head
                    cases.append((f"{name} ew16={ew16} overlap {src} {label}",
                                  gs(opcode, ew16=ew16, count=count, scalar=length, **fields)))
            # With s = 0 the operand it sizes has no range and cannot overlap.
            cases.append((f"{name} ew16={ew16} s=0 heads equal",
                          gs(opcode, ew16=ew16, scalar=0, vd_head=100, vs1_head=100)))
        # Illegal forms and rule order.
        cases.append((f"{name} sf", gs(opcode, sf=1)))
        cases.append((f"{name} rsvd_lo", gs(opcode, rsvd_lo=4)))
        cases.append((f"{name} rsvd_hi", gs(opcode, rsvd_hi=0x80)))
        cases.append((f"{name} zero count", gs(opcode, count=0, vd_head=REG_SPACE - 1,
                                             vs1_head=REG_SPACE - 1, vs2_head=REG_SPACE - 1,
                                             scalar=(1 << 32) - 1)))
        cases.append((f"{name} range beats overlap", gs(opcode, vd_head=nreg - 1, vs1_head=nreg - 1,
                                                      count=64, scalar=64)))
    for label, case_cmd in cases:
        await bench.evaluate(case_cmd, chan, {}, label=label)
        await bench.evaluate(case_cmd, chan, {}, ecc_err=True, label=f"{label} ecc")

    # Windows: each operand exactly inside, then one register outside.
    for opcode in (model.OP_GATHER, model.OP_SCATTER):
        cand = gs(opcode, count=32, scalar=64, vd_head=40, vs1_head=100, vs2_head=200)
        ranges = model.ranges(cand, nreg)
        reads = [r for r in (ranges["vs1"], ranges["vs2"]) if r is not None]
        rd = (min(r[0] for r in reads), max(r[1] for r in reads))
        wr = ranges["vd"]
        for label, rd_window, wr_window in [
                ("exact", rd, wr), ("rd base one high", (rd[0] + 1, rd[1]), wr),
                ("rd limit one low", (rd[0], rd[1] - 1), wr), ("wr base one high", rd, (wr[0] + 1, wr[1])),
                ("wr limit one low", rd, (wr[0], wr[1] - 1)), ("swapped", wr, rd)]:
            await bench.write_window(chan, 0, *rd_window)
            await bench.write_window(chan, 1, *wr_window)
            await bench.evaluate(cand, chan, {}, label=f"{model.OP_NAMES[opcode]} window {label}")
            # s = 0: the unused range lies outside every window and passes.
            await bench.evaluate(gs(opcode, count=32, scalar=0, vd_head=40, vs1_head=100, vs2_head=200),
                                 chan, {}, label=f"{model.OP_NAMES[opcode]} s=0 window {label}")
        await bench.write_window(chan, 0, 0, nreg - 1)
        await bench.write_window(chan, 1, 0, nreg - 1)

    # Hazards both ways: a gather/scatter candidate against running and
    # reserved element-wise or gather/scatter commands, and an element-wise
    # candidate against a running gather/scatter, at every edge.
    gather = gs(model.OP_GATHER, count=32, scalar=64, vd_head=40, vs1_head=100, vs2_head=200)
    scatter = gs(model.OP_SCATTER, count=32, scalar=64, vd_head=40, vs1_head=100, vs2_head=200)
    adder = model.encode(opcode=model.OP_ADD, count=8 * 8, vd_head=40, vs1_head=100, vs2_head=200)
    for cand_label, cand in (("gather", gather), ("scatter", scatter), ("add", adder)):
        cand_ranges = model.ranges(cand, nreg)
        for holder_label, holder in (("gather", gather), ("scatter", scatter), ("add", adder)):
            holder_ranges = model.ranges(holder, nreg)
            for name, target in holder_ranges.items():
                for mine_name, mine in cand_ranges.items():
                    if target is None or mine is None:
                        continue
                    length = target[1] - target[0]
                    # The holder's operand moved to meet the candidate's at an
                    # edge, or to lie just off it; the holder's other operands
                    # are moved out of the way.
                    for shift_label, head in (("onto", mine[0]), ("touch tail", mine[1]),
                                              ("past tail", mine[1] + 1),
                                              ("touch head", mine[0] - length),
                                              ("before head", mine[0] - length - 1)):
                        head = max(0, min(head, nreg - 1 - length))
                        placed = {"vd": (nreg - 1, nreg - 1), "vs1": None, "vs2": None}
                        placed[name] = (head, head + length)
                        label = f"{cand_label} {mine_name} vs {holder_label} {name} {shift_label}"
                        await bench.evaluate(cand, chan, {other: placed}, label=f"{label} active")
                        await bench.evaluate(cand, chan, {}, reserved={other: placed},
                                             label=f"{label} reserved")
    # A scatter with s = 0 writes nothing: a reader of its vd head never waits.
    holder = model.ranges(gs(model.OP_SCATTER, scalar=0, vd_head=100), nreg)
    await bench.evaluate(model.encode(opcode=model.OP_ADD, count=8, vd_head=300, vs1_head=100,
                                      vs2_head=101), chan, {other: holder},
                         label="reader of an s=0 scatter's vd head")
    dut._log.info(f"gather/scatter verdicts: {bench.stats}")
    for key in ("gs start/0", "gs wait/0", "gs reject/1", "gs reject/2", "gs reject/3",
                "gs reject/4", "gs reject/6"):
        assert bench.stats.get(key, 0) > 0, f"never saw {key}: {bench.stats}"


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def back_to_back_picks(dut):
    """The scheduler picks a head in every cycle while the previous one is
    checked: each verdict comes from the candidate picked one cycle earlier,
    never from the head on the pick lines, with bubbles (no pick) between."""
    bench = CheckerBench(dut)
    await bench.start()
    rng = random.Random(53 + bench.nreg + bench.channels + bench.stimulus_seed)
    random.seed(54 + bench.stimulus_seed)
    pending = None   # (cmd, chan, active, reserved, ecc) picked last cycle
    checked = 0
    for index in range(5000):
        if rng.random() < 0.2:
            item = None
        else:
            pick = rng.random()
            if pick < 0.4:
                cmd = laid_out_command(rng, bench.nreg)
            elif pick < 0.7:
                cmd = laid_out_gs(rng, bench.nreg)
            else:
                cmd = random_command(rng, bench.nreg)
            chan = rng.randrange(bench.channels)
            active = random_active(rng, bench, cmd, chan)
            active.pop(chan, None)
            reserved = random_reserved(rng, bench, cmd, chan, active) if rng.random() < 0.4 else {}
            item = (cmd, chan, active, reserved, rng.random() < 0.02)
        if item is None:
            bench.drive_no_pick()
        else:
            bench.drive_pick(item[0], item[1])
        query = None
        if pending is None:
            bench.drive_idle_check()
        else:
            cmd, chan, active, reserved, ecc = pending
            query = bench.drive_check(chan, active, ecc, None, reserved)
        await ReadOnly()
        if pending is None:
            assert VERDICT.get(int(dut.chk_sched_verdict_o.value)) == "wait", (
                f"step {index}: verdict without a candidate under check")
        else:
            bench.compare(cmd, chan, active, ecc, query, f"back-to-back step {index}", reserved)
            checked += 1
        await FallingEdge(dut.clk_i)
        pending = item
    dut.sched_chk_valid_i.value = 0
    bench.drive_no_pick()
    dut._log.info(f"back-to-back verdicts over {checked} checks: {bench.stats}")
    assert checked > 3500, f"only {checked} candidates checked"
    for key in ("start/0", "wait/0", "reject/1", "reject/2", "reject/4"):
        assert bench.stats.get(key, 0) > 50, f"back-to-back cases produced few {key}: {bench.stats}"
