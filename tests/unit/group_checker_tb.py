"""cocotb tests of iv_group_checker. The expected verdicts come from the
bench's own reference of the start checks (operand table, rules 1 to 6 and
the dirty-head table of the specification), cross-checked against the Python
model's check() on every case. Active commands and older reservations are
presented as the FIFO heads of their channels (fixed command, raw bits and
dirty flag per channel), held for the pick and the check cycle as the head
contract requires; the checker decodes their ranges itself. Covered:
directed edges and thousands of random candidates with random windows,
active commands and older reservations; the registered decode of started and
waiting candidates; every head's exported ranges; the zero-count flag;
window and lock registers; the pool-window query, which sees active
commands only and counts an active command whose ranges are not known good
as a hit; gather and scatter rules; candidates picked back to back; and the
cancel rule: a dirty head or stale or odd tail register of a compared
channel, or an odd candidate register, cancels the check, which is then
retried on clean bits. Plusarg stimulus_seed offsets the seeds of the random
tests, so that configurations with the same parameters draw different
candidates."""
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
ERR_NONE, ERR_ILLEGAL, ERR_RANGE, ERR_WINDOW, ERR_OVERLAP = 0, 1, 2, 3, 4
ERR_CMD_ECC = 6

# Packed layouts from iv_pkg, MSB first in declaration order.
RANGE_FIELDS = [("valid", 1), ("head", 13), ("tail", 13)]
RANGE_BITS = 27
RANGES_ORDER = ["vd", "vs1", "vs2"]  # cmd_ranges_t, MSB first
RANGES_BITS = 3 * RANGE_BITS


def unpack(value, layout):
    """Packed struct value -> dict, fields MSB first."""
    fields = {}
    position = sum(width for _, width in layout)
    for name, width in layout:
        position -= width
        fields[name] = (value >> position) & ((1 << width) - 1)
    return fields


def unpack_ranges(value):
    out = {}
    for index, name in enumerate(RANGES_ORDER):
        shift = (2 - index) * RANGE_BITS
        fields = unpack((value >> shift) & ((1 << RANGE_BITS) - 1), RANGE_FIELDS)
        out[name] = (fields["head"], fields["tail"]) if fields["valid"] else None
    return out


# ---------------------------------------------------------------------------
# Reference of the start checks, written from the specification's command
# format, element groups, operand table and rules 1 to 6.
# ---------------------------------------------------------------------------
ELEMENTWISE = (1, 2, 3, 4)   # ADD SUB MUL AXPY
OP_DOT, OP_GATHER, OP_SCATTER = 5, 6, 7


def field(cmd, lsb, width):
    return (cmd >> lsb) & ((1 << width) - 1)


def spec_fields(cmd):
    return {"opcode": field(cmd, 0, 6), "ew16": field(cmd, 6, 1), "sf": field(cmd, 7, 1),
            "vd": field(cmd, 8, 13), "vs1": field(cmd, 21, 13), "vs2": field(cmd, 34, 13),
            "rsvd_lo": field(cmd, 47, 9), "count": field(cmd, 64, 24),
            "rsvd_hi": field(cmd, 88, 8), "scalar": field(cmd, 96, 32)}


def spec_group(head, elements, elem_bits):
    """Registers h .. h + ceil(n / L) - 1 of an n-element group; None if empty."""
    if elements == 0:
        return None
    per_reg = VLEN // elem_bits
    return (head, head + -(-elements // per_reg) - 1)


def spec_ranges(cmd):
    """{vd, vs1, vs2} -> (head, tail) or None; a zero count or an unlisted
    opcode has none. Tails are not clipped."""
    f = spec_fields(cmd)
    none = {"vd": None, "vs1": None, "vs2": None}
    op, count, ew = f["opcode"], f["count"], 16 if f["ew16"] else 8
    if count == 0 or not 1 <= op <= 7:
        return none
    if op in ELEMENTWISE:
        no_vs2 = f["sf"] and op != 4
        return {"vd": spec_group(f["vd"], count, ew), "vs1": spec_group(f["vs1"], count, ew),
                "vs2": None if no_vs2 else spec_group(f["vs2"], count, ew)}
    if op == OP_DOT:
        return {"vd": (f["vd"], f["vd"]), "vs1": spec_group(f["vs1"], count, ew),
                "vs2": None if f["sf"] else spec_group(f["vs2"], count, ew)}
    if op == OP_GATHER:
        return {"vd": spec_group(f["vd"], count, ew), "vs1": spec_group(f["vs1"], f["scalar"], ew),
                "vs2": spec_group(f["vs2"], count, 16)}
    return {"vd": spec_group(f["vd"], f["scalar"], ew), "vs1": spec_group(f["vs1"], count, ew),
            "vs2": spec_group(f["vs2"], count, 16)}


def meet(first, second):
    return first is not None and second is not None and first[0] <= second[1] and \
        second[0] <= first[1]


def spec_check(cmd, window, holders, nreg, ecc_err):
    """(verdict, err) of rules 1 to 6; holders: ranges of the other channels'
    active commands and older reservations."""
    if ecc_err:
        return "reject", ERR_CMD_ECC
    f = spec_fields(cmd)
    op = f["opcode"]
    if not 1 <= op <= 7 or f["rsvd_lo"] or f["rsvd_hi"] or (f["sf"] and op in (4, 6, 7)):
        return "reject", ERR_ILLEGAL
    rng = spec_ranges(cmd)
    used = {name: r for name, r in rng.items() if r is not None}
    if not used:
        return "start", ERR_NONE
    if any(r[1] >= nreg or r[1] >= REG_SPACE for r in used.values()):
        return "reject", ERR_RANGE
    for name, r in used.items():
        base, limit = window["wr" if name == "vd" else "rd"]
        if not base <= r[0] <= r[1] <= limit:
            return "reject", ERR_WINDOW
    vd = rng["vd"]
    if op in ELEMENTWISE:
        if any(meet(vd, rng[s]) and rng[s][0] != vd[0] for s in ("vs1", "vs2")):
            return "reject", ERR_OVERLAP
    elif op in (OP_GATHER, OP_SCATTER):
        if meet(vd, rng["vs1"]) or meet(vd, rng["vs2"]):
            return "reject", ERR_OVERLAP
    for other in holders:
        if meet(rng["vs1"], other["vd"]) or meet(rng["vs2"], other["vd"]) or \
                any(meet(vd, other[name]) for name in RANGES_ORDER):
            return "wait", ERR_NONE
    return "start", ERR_NONE


def in_pool(cmd, nreg):
    return all(r is None or r[1] < nreg for r in spec_ranges(cmd).values())


def holder_ok(cmd, nreg):
    """A command that can be running or reserved: it passed rules 1 to 5 (the
    windows aside) and has at least one range."""
    full = {"rd": (0, REG_SPACE - 1), "wr": (0, REG_SPACE - 1)}
    return spec_check(cmd, full, [], nreg, False) == ("start", ERR_NONE) and \
        any(r is not None for r in spec_ranges(cmd).values())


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


def raw_upset(rng, uncorrectable=False):
    """XOR mask of the raw head bits under an upset: one data bit, or none
    (a check bit flipped, data intact), or two bits when uncorrectable."""
    if uncorrectable:
        first = rng.randrange(CMD_BITS)
        second = (first + rng.randrange(1, CMD_BITS)) % CMD_BITS
        return (1 << first) | (1 << second) if rng.random() < 0.8 else 0
    return 0 if rng.random() < 0.2 else 1 << rng.randrange(CMD_BITS)


# Upsets a check may see (see CheckerBench.evaluate).
UPSET_KINDS = ("dirty", "stale", "tails", "cand", "own", "persist", "idle_dirty", "idle_tails")


class CheckerBench:
    def __init__(self, dut):
        self.dut = dut
        self.channels = int(dut.CHANNELS.value)
        self.nreg = int(dut.NREG.value)
        self.short_w = self.nreg.bit_length() - 1
        self.stimulus_seed = stimulus_seed_plusarg()
        self.windows = [{"rd": (0, self.nreg - 1), "wr": (0, self.nreg - 1)}
                        for _ in range(self.channels)]
        self.locks = 0
        self.stats = {}
        self.rng = random.Random(977 + self.stimulus_seed)
        # Internal registers an upset is planted in (plain flops with parity).
        self.tails_w = 2 + 3 + 3 * self.short_w
        self.cand_w = 1 + 5 + 3 * REG_BITS + 3 + 3 * self.short_w

    async def start(self):
        dut = self.dut
        # Reset is asserted before the first evaluation, so no edge of the
        # random initial state is ever seen out of reset.
        dut.rst_ni.value = Immediate(0)
        dut.fifo_chk_head_flat_i.value = 0
        dut.fifo_chk_head_dirty_i.value = 0
        dut.sched_chk_pick_valid_i.value = 0
        dut.sched_chk_pick_onehot_i.value = 0
        dut.sched_chk_valid_i.value = 0
        dut.sched_chk_chan_i.value = 0
        dut.sched_chk_ecc_err_i.value = 0
        dut.sched_chk_active_i.value = 0
        dut.sched_chk_reserved_i.value = 0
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
        # The internal registers the upset cases write must have the layout
        # assumed here.
        for chan in range(self.channels):
            width = len(dut.u_dut.chan_tails_q[chan].value)
            assert width == self.tails_w, f"tail register width {width}, expected {self.tails_w}"
        width = len(dut.u_dut.cand_q.value)
        assert width == self.cand_w, f"candidate register width {width}, expected {self.cand_w}"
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

    def reference(self, cmd, chan, active, reserved, ecc_err):
        """Verdict of the bench's reference, cross-checked with the model."""
        holders = [spec_ranges(c) for other, c in list(active.items()) + list(reserved.items())
                   if other != chan]
        want = spec_check(cmd, self.windows[chan], holders, self.nreg, ecc_err)
        model_want = model.check(cmd, chan, self.windows[chan],
                                 {o: model.ranges(c, self.nreg) for o, c in active.items()},
                                 self.nreg, ecc_err,
                                 reserved={o: model.ranges(c, self.nreg)
                                           for o, c in reserved.items()})
        assert want == model_want, (
            f"bench reference {want} and model {model_want} disagree on {cmd:#034x}")
        return want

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

    def drive_heads(self, fixed, dirty=0, flips=None):
        """Raw heads (fixed command XOR the upset's flips) and dirty flags."""
        flips = flips or {}
        flat = 0
        for chan, head in enumerate(fixed):
            flat |= (head ^ flips.get(chan, 0)) << (chan * CMD_BITS)
        self.dut.fifo_chk_head_flat_i.value = flat
        self.dut.fifo_chk_head_dirty_i.value = dirty

    def drive_pick_lines(self, chan):
        self.dut.sched_chk_pick_valid_i.value = int(chan is not None)
        if chan is None:
            # No pick: the one-hot is zero, as the scheduler drives it.
            self.dut.sched_chk_pick_onehot_i.value = 0
        else:
            self.dut.sched_chk_pick_onehot_i.value = 1 << chan

    def drive_no_pick(self):
        """No pick and no check; the heads carry garbage, dirty or not."""
        self.drive_heads([random.getrandbits(CMD_BITS) for _ in range(self.channels)],
                         random.getrandbits(self.channels))
        self.drive_pick_lines(None)

    def drive_idle_check(self):
        """No candidate under check; the other inputs carry garbage."""
        dut = self.dut
        dut.sched_chk_valid_i.value = 0
        dut.sched_chk_chan_i.value = random.randrange(self.channels)
        dut.sched_chk_ecc_err_i.value = random.getrandbits(1)
        # A channel is never both active and reserved, valid or not.
        active = random.getrandbits(self.channels)
        dut.sched_chk_active_i.value = active
        dut.sched_chk_reserved_i.value = random.getrandbits(self.channels) & ~active
        dut.fe_chk_query_addr_i.value = random.randrange(REG_SPACE)

    def drive_check_lines(self, chan, active, reserved, ecc_err, query):
        dut = self.dut
        dut.sched_chk_valid_i.value = 1
        dut.sched_chk_chan_i.value = chan
        dut.sched_chk_ecc_err_i.value = int(ecc_err)
        dut.sched_chk_active_i.value = sum(1 << c for c in active)
        dut.sched_chk_reserved_i.value = sum(1 << c for c in reserved)
        dut.fe_chk_query_addr_i.value = query

    def flip_tails(self, chan, bit):
        handle = self.dut.u_dut.chan_tails_q[chan]
        handle.value = int(handle.value) ^ (1 << bit)

    def flip_cand(self, bit):
        handle = self.dut.u_dut.cand_q
        handle.value = int(handle.value) ^ (1 << bit)

    def cand_flip_bits(self, cmd, ecc_err):
        """Bits of the candidate register an upset may be planted in without
        changing what the bound checker compares outside a cancel: every bit
        but the zero-count flag under CMD_ECC; otherwise the parity bit and
        the class bits (ranges intact) of a legal candidate within the pool."""
        top = self.cand_w - 1
        zero_bit = top - 3
        if ecc_err:
            return [b for b in range(self.cand_w) if b != zero_bit]
        full = {"rd": (0, REG_SPACE - 1), "wr": (0, REG_SPACE - 1)}
        if spec_check(cmd, full, [], self.nreg, False)[1] in (ERR_ILLEGAL, ERR_RANGE):
            return [top]
        return [top, top - 1, top - 2, top - 4, top - 5]

    # -----------------------------------------------------------------------
    # One pick cycle and one check cycle
    # -----------------------------------------------------------------------
    def compare(self, check, before, now, flipped, label):
        """Outputs of a check cycle (read in the read-only phase) against the
        reference. check: the candidate and its scope; before / now: (fixed
        heads, dirty mask) of the pick cycle and of this cycle; flipped:
        {'tails': set of channels, 'cand': bool}. Returns (verdict, err), or
        ('cancel', 0)."""
        dut = self.dut
        cmd, chan, ecc_err = check["cmd"], check["chan"], check["ecc"]
        active, reserved, query = check["active"], check["reserved"], check["query"]
        fixed_before, dirty_before = before
        fixed_now, dirty_now = now
        for other in set(active) | set(reserved) | {chan}:
            assert fixed_before[other] == fixed_now[other], (
                f"bench: head of channel {other} changed under its command")

        def known_good(other):
            return not (dirty_before >> other) & 1 and not (dirty_now >> other) & 1 and \
                other not in flipped["tails"]

        scope = [o for o in set(active) | set(reserved) if o != chan]
        bad = [o for o in scope if not known_good(o)]
        want_cancel = flipped["cand"] or bool(bad)
        where = (f"{label} cmd={cmd:#034x} {model.decode(cmd)} chan={chan} ecc={int(ecc_err)} "
                 f"windows={self.windows[chan]} "
                 f"active={ {o: spec_ranges(c) for o, c in active.items()} } "
                 f"reserved={ {o: spec_ranges(c) for o, c in reserved.items()} } "
                 f"dirty before={dirty_before:#x} now={dirty_now:#x} "
                 f"flipped={flipped}")
        got_cancel = int(dut.chk_sched_cancel_o.value)
        assert got_cancel == int(want_cancel), (
            f"cancel {got_cancel}, expected {int(want_cancel)}: {where}")
        want = self.reference(cmd, chan, active, reserved, ecc_err)
        if want_cancel:
            self.count("cancelled")
        else:
            got_verdict = VERDICT.get(int(dut.chk_sched_verdict_o.value), "invalid")
            got_err = int(dut.chk_sched_err_o.value)
            assert (got_verdict, got_err) == want, (
                f"verdict {got_verdict}/{got_err}, reference {want[0]}/{want[1]}: {where}")
            self.count(f"{want[0]}/{want[1]}")
            if spec_fields(cmd)["opcode"] in (OP_GATHER, OP_SCATTER):
                self.count(f"gs {want[0]}/{want[1]}")
            if reserved and want[0] == "wait" and \
                    self.reference(cmd, chan, active, {}, ecc_err)[0] == "start":
                self.count("wait on a reservation only")
            if want[0] in ("start", "wait"):
                # The registered decode the verdict came from.
                got_ranges = unpack_ranges(int(dut.u_dut.cand_ranges.value))
                assert got_ranges == spec_ranges(cmd), (
                    f"candidate ranges {got_ranges}, reference {spec_ranges(cmd)}: {where}")
            # The zero-count flag the scheduler retires a START with (from
            # the raw bits of an uncorrectable candidate: not compared).
            got_zero = int(dut.chk_sched_zero_o.value)
            assert ecc_err or got_zero == int(spec_fields(cmd)["count"] == 0), (
                f"zero flag {got_zero}: {where}")
        # The pool-window query sees running commands only: a reservation has
        # not touched the pool yet. Ranges not known good count as a hit.
        in_range = any(r is not None and r[0] <= query <= r[1]
                       for c in active.values() for r in spec_ranges(c).values())
        unknown = any(not known_good(o) for o in active)
        want_hit = in_range or unknown
        got_hit = int(dut.chk_fe_query_hit_o.value)
        assert got_hit == int(want_hit), (
            f"query hit {got_hit} for register {query}, expected {int(want_hit)}: {where}")
        self.count(f"query/{int(want_hit)}")
        if unknown and not in_range:
            self.count("query hit on unknown-good ranges only")
        if not want_hit and any(r is not None and r[0] <= query <= r[1]
                                for c in reserved.values() for r in spec_ranges(c).values()):
            self.count("query in a reserved range only")
        # Every known-good head's ranges as exported, own channel included.
        obs = int(dut.chk_obs_ranges_flat_o.value)
        for other in set(scope) | {chan}:
            if known_good(other) and in_pool(fixed_now[other], self.nreg):
                got = unpack_ranges((obs >> (other * RANGES_BITS)) & ((1 << RANGES_BITS) - 1))
                assert got == spec_ranges(fixed_now[other]), (
                    f"channel {other} exported ranges {got}, reference "
                    f"{spec_ranges(fixed_now[other])}: {where}")
                self.count("exported ranges compared")
        return ("cancel", 0) if want_cancel else want

    def pick_heads(self, cmd, chan, holders):
        fixed = [self.other_head(cmd) for _ in range(self.channels)]
        for other, holder in holders.items():
            fixed[other] = holder
        fixed[chan] = cmd
        return fixed

    async def evaluate(self, cmd, chan, active, ecc_err=False, query=None, label="",
                       reserved=None, upset=None):
        """Pick one candidate (at a falling edge), check it in the next cycle
        and compare with the reference; a cancelled check is picked and
        checked again on clean bits. Returns the final (verdict, err).

        active / reserved: {chan: command} of running commands and of waiting
        channels whose reservation is older than the candidate's; a channel
        is one or the other. The candidate's own channel may be marked active
        only with the candidate as its head. Their heads hold through both
        cycles; the other channels carry garbage, dirty or not, and in the
        check cycle another channel may be picked.
        upset: None or (kind, channel or bit, cycles): 'dirty' (the channel's
        head dirty in the check cycle), 'stale' (dirty in the pick cycle),
        'tails' (a bit of the channel's tail register flipped), 'cand' (a
        bit of the candidate register flipped), 'own' (the candidate's head
        dirty in the check cycle), 'persist' (the channel dirty in every
        cycle for `cycles` attempts), 'idle_dirty' / 'idle_tails' (the same
        on a channel outside the check).
        """
        dut = self.dut
        reserved = dict(reserved or {})
        active = dict(active)
        rng = self.rng
        assert not set(active) & set(reserved), "bench: a channel both active and reserved"
        assert chan not in reserved, "bench: a candidate is never compared with its own reservation"
        if chan in active:
            assert active[chan] == cmd and not ecc_err, "bench: an active own channel holds the candidate"
        holders = dict(active)
        holders.update(reserved)
        for other, holder in holders.items():
            if other != chan:
                assert holder_ok(holder, self.nreg), f"bench: channel {other} holds {holder:#x}"
        if query is None:
            query = rng.randrange(REG_SPACE if rng.random() < 0.1 else self.nreg)
        free = [c for c in range(self.channels) if c != chan and c not in holders]
        attempts = upset[2] if upset and upset[0] == "persist" else 1
        result = None
        own_flip = raw_upset(rng, True) if ecc_err else 0
        for attempt in range(attempts + 1):
            kind = upset[0] if upset and attempt < attempts else None
            target = upset[1] if kind else None
            # Pick cycle: the candidate's head, clean unless uncorrectable.
            fixed_a = self.pick_heads(cmd, chan, holders)
            dirty_a = sum(1 << c for c in free if rng.random() < 0.25)
            flips_a = {c: raw_upset(rng) for c in free}
            if ecc_err:
                dirty_a |= 1 << chan
                flips_a[chan] = own_flip
            if kind in ("stale", "persist"):
                dirty_a |= 1 << target
                flips_a[target] = raw_upset(rng, kind == "persist")
            self.drive_heads(fixed_a, dirty_a, flips_a)
            self.drive_pick_lines(chan)
            self.drive_idle_check()
            await ReadOnly()
            assert VERDICT.get(int(dut.chk_sched_verdict_o.value)) == "wait", (
                f"{label}: verdict without a candidate under check")
            assert int(dut.chk_sched_cancel_o.value) == 0, f"{label}: cancel without a check"
            await FallingEdge(dut.clk_i)
            # Check cycle.
            fixed_b = list(fixed_a)
            dirty_b = 0
            flips_b = {}
            for other in free:
                fixed_b[other] = random.getrandbits(CMD_BITS)
                if rng.random() < 0.25:
                    dirty_b |= 1 << other
                    flips_b[other] = raw_upset(rng)
            new_pick = None
            choice = rng.random()
            pickable = [c for c in free if not (dirty_b >> c) & 1]
            if choice < 0.4 and pickable:
                new_pick = rng.choice(pickable)
            elif choice < 0.55 and reserved:
                new_pick = rng.choice(sorted(reserved))
            if ecc_err:
                dirty_b |= 1 << chan
                flips_b[chan] = own_flip
            if kind == "own":
                dirty_b |= 1 << chan
                flips_b[chan] = raw_upset(rng)
            if kind in ("dirty", "persist", "idle_dirty"):
                dirty_b |= 1 << target
                flips_b[target] = raw_upset(rng, kind == "persist")
            if new_pick is not None and (dirty_b >> new_pick) & 1:
                new_pick = None
            self.drive_heads(fixed_b, dirty_b, flips_b)
            self.drive_pick_lines(new_pick)
            self.drive_check_lines(chan, active, reserved, ecc_err, query)
            flipped = {"tails": set(), "cand": False}
            if kind in ("tails", "idle_tails"):
                bit = upset[3] if len(upset) > 3 else rng.randrange(self.tails_w)
                self.flip_tails(target, bit)
                flipped["tails"].add(target)
            if kind == "cand":
                self.flip_cand(target)
                flipped["cand"] = True
            await ReadOnly()
            check = {"cmd": cmd, "chan": chan, "ecc": ecc_err, "active": active,
                     "reserved": reserved, "query": query}
            result = self.compare(check, (fixed_a, dirty_a), (fixed_b, dirty_b), flipped,
                                  f"{label} attempt {attempt}" + (f" upset {upset}" if kind else ""))
            if kind:
                want_cancel = kind not in ("own", "idle_dirty", "idle_tails")
                assert (result[0] == "cancel") == want_cancel, (
                    f"bench: upset {upset} expected {'a' if want_cancel else 'no'} cancel")
                self.count(f"upset {kind}")
            await FallingEdge(dut.clk_i)
            dut.sched_chk_valid_i.value = 0
            self.drive_no_pick()
            if result[0] != "cancel":
                break
        assert result[0] != "cancel", f"{label}: still cancelled on clean bits"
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


def group_regs(elements, lanes):
    return -(-elements // lanes)


def elements_for(rng, nregs, lanes):
    """An element count that covers exactly `nregs` registers of `lanes` lanes."""
    return (nregs - 1) * lanes + rng.randint(1, lanes)


def holder_command(rng, nreg, fixed, avoid=(), opcode=None, tries=300):
    """A command that can be running or reserved (rules 1 to 5 pass) whose
    operands in `fixed` ({name: (head, tail)} or {name: None} for unused) are
    exactly those; its other operands lie off the `avoid` ranges where the
    pool leaves room, and off each other."""
    for attempt in range(tries):
        spread = attempt < tries // 2
        op = opcode or rng.choice([1, 2, 3, 4, 5, 6, 6, 7, 7])
        ew16 = rng.randrange(2)
        lanes = 4 if ew16 else 8
        sf = 0
        if op in (1, 2, 3, 5):
            if fixed.get("vs2", 0) is None:
                sf = 1
            elif "vs2" not in fixed:
                sf = int(rng.random() < 0.2)
        # Element counts: count sizes vd/vs1/vs2 per the operand table, the
        # scalar sizes gather vs1 or scatter vd.
        need = {}
        for name, rng_fixed in fixed.items():
            length = None if rng_fixed is None else rng_fixed[1] - rng_fixed[0] + 1
            if op in ELEMENTWISE or (op == OP_DOT and name != "vd"):
                key, per = "count", lanes
            elif op == OP_DOT:
                key, per = None, None
            elif name == "vs2":
                key, per = "count", 4
            elif (op == OP_GATHER) == (name == "vs1"):
                key, per = "scalar", lanes
            else:
                key, per = "count", lanes
            need[name] = (key, per, length)
        count = scalar = None
        possible = True
        for name, (key, per, length) in need.items():
            if key is None:
                possible = possible and length == 1
                continue
            if length is None:
                if key == "scalar":
                    scalar = 0 if scalar in (None, 0) else -1
                elif not (name == "vs2" and sf):
                    possible = False
                continue
            low, high = (length - 1) * per + 1, length * per
            value = count if key == "count" else scalar
            if value is None:
                value = rng.randint(low, high)
            elif not low <= value <= high:
                possible = False
            if key == "count":
                count = value
            else:
                scalar = value
        if not possible or (scalar is not None and scalar < 0):
            continue
        if count is None:
            count = rng.randint(1, 3 * lanes) if rng.random() < 0.8 else \
                rng.randint(1, lanes * max(1, nreg // 8))
        if count > COUNT_MAX:
            continue
        if scalar is None:
            scalar = rng.randint(1, 3 * lanes) if op in (OP_GATHER, OP_SCATTER) and \
                rng.random() < 0.85 else rng.getrandbits(32)
        heads = {name: (r[0] if r is not None else rng.randrange(nreg))
                 for name, r in fixed.items()}
        probe = model.encode(opcode=op, ew16=ew16, sf=sf, count=count, scalar=scalar,
                             vd_head=0, vs1_head=0, vs2_head=0)
        lengths = {name: (None if r is None else r[1] - r[0] + 1)
                   for name, r in spec_ranges(probe).items()}
        taken = [r for r in fixed.values() if r is not None]
        placed_ok = True
        for name in RANGES_ORDER:
            if name in heads:
                continue
            length = lengths[name]
            if length is None:
                heads[name] = rng.randrange(nreg)
                continue
            if length > nreg:
                placed_ok = False
                break
            for _ in range(60):
                head = rng.randrange(nreg - length + 1)
                span = (head, head + length - 1)
                if not spread or not any(meet(span, r) for r in list(avoid) + taken):
                    break
            else:
                placed_ok = False
                break
            heads[name] = head
            taken.append(span)
        if not placed_ok:
            continue
        cmd = model.encode(opcode=op, ew16=ew16, sf=sf, count=count, scalar=scalar,
                           vd_head=heads["vd"], vs1_head=heads["vs1"], vs2_head=heads["vs2"],
                           tag=rng.getrandbits(8))
        got = spec_ranges(cmd)
        if holder_ok(cmd, nreg) and all(got[name] == r for name, r in fixed.items()):
            return cmd
    raise AssertionError(f"bench: no command holds {fixed} (opcode {opcode}, nreg {nreg})")


def random_holder(rng, nreg):
    """A random command that can be running or reserved."""
    while True:
        if rng.random() < 0.3:
            cmd = laid_out_gs(rng, nreg, shape="disjoint")
        else:
            cmd = laid_out_command(rng, nreg, shape="disjoint")
        if holder_ok(cmd, nreg):
            return cmd


def random_active(rng, bench, candidate, chan, exclude=()):
    """Running commands of other channels: unrelated, or with one operand
    placed against the candidate's ranges (exact, one-register and adjacent
    overlaps), a source sometimes unused."""
    active = {}
    cand = spec_ranges(candidate)
    cand_used = [r for r in cand.values() if r is not None and r[1] < bench.nreg]
    for other in range(bench.channels):
        if other == chan or other in exclude:
            continue
        if rng.random() < 0.5:
            continue
        fixed = {}
        if cand_used and rng.random() < 0.6:
            target = rng.choice(cand_used)
            name = rng.choice(RANGES_ORDER)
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
                fixed[name] = placed
        if rng.random() < 0.2:
            dropped = rng.choice(["vs1", "vs2"])
            if dropped not in fixed:
                fixed[dropped] = None
        active[other] = placed_holder(rng, bench.nreg, fixed)
    return active


def placed_holder(rng, nreg, fixed):
    """holder_command() for random cases: a placement no command can hold (a
    long index group beside an unused source, say) drops the unused source,
    then the placement."""
    for attempt in (fixed, {n: r for n, r in fixed.items() if r is not None}):
        if attempt:
            try:
                return holder_command(rng, nreg, attempt, tries=80)
            except AssertionError:
                continue
    return random_holder(rng, nreg)


def random_reserved(rng, bench, candidate, chan, active):
    """Reservations of waiting channels (neither the candidate's nor an active
    one): unrelated commands, or placed against the candidate's ranges."""
    reserved = {}
    free = [other for other in range(bench.channels) if other != chan and other not in active]
    for other in free:
        if rng.random() < 0.5:
            continue
        placed = random_active(rng, bench, candidate, chan)
        reserved[other] = placed.get(other) or random_holder(rng, bench.nreg)
    return reserved


def random_upset(rng, bench, cmd, chan, active, reserved, ecc_err, rate=0.08):
    """An upset for a random case, or None."""
    if rng.random() >= rate:
        return None
    scope = sorted(o for o in set(active) | set(reserved) if o != chan)
    free = [c for c in range(bench.channels) if c != chan and c not in active and
            c not in reserved]
    kinds = ["cand", "own"]
    if scope:
        kinds += ["dirty", "dirty", "stale", "tails", "persist"]
    if free:
        kinds += ["idle_dirty", "idle_tails"]
    kind = rng.choice(kinds)
    if kind == "cand":
        return ("cand", rng.choice(bench.cand_flip_bits(cmd, ecc_err)), 1)
    if kind == "own":
        if ecc_err:
            return None
        return ("own", chan, 1)
    if kind.startswith("idle"):
        return (kind, rng.choice(free), 1)
    return (kind, rng.choice(scope), rng.randint(1, 3) if kind == "persist" else 1)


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
    """Named edge cases of every rule, each against the reference."""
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
    cand_used = [vd, vs1, vs2]
    place = random.Random(5 + bench.stimulus_seed)
    # The candidate's own channel marked active, its head the candidate: it
    # would conflict with itself on every range, and is ignored.
    await bench.evaluate(cand, chan, {chan: cand}, label="own channel active alone")
    for name, target in [("vd", vd), ("vs1", vs1), ("vs2", vs2)]:
        for other_name in ("vd", "vs1", "vs2"):
            for label, placed in [("exact", target), ("touch tail", (target[1], target[1] + 3)),
                                  ("touch head", (target[0] - 3, target[0])),
                                  ("past tail", (target[1] + 1, target[1] + 4)),
                                  ("before head", (target[0] - 4, target[0] - 1)),
                                  ("cover", (target[0] - 1, target[1] + 1))]:
                # The holder's other operands lie off the candidate's ranges.
                holder = holder_command(place, nreg, {other_name: placed}, avoid=cand_used)
                await bench.evaluate(cand, chan, {other: holder},
                                     label=f"hazard cand {name} vs active {other_name} {label}")
                # The candidate's own channel marked active beside it is ignored.
                await bench.evaluate(cand, chan, {chan: cand, other: holder},
                                     label=f"own channel and {name} vs {other_name} {label}")
    # A waiting candidate against several actives, one conflicting.
    many = {c: holder_command(place, nreg, {"vd": (nreg - 1 - c, nreg - 1 - c)}, avoid=cand_used)
            for c in range(bench.channels) if c != chan}
    await bench.evaluate(cand, chan, many, label="many actives, no conflict")
    if bench.channels > 2:
        many[other] = holder_command(place, nreg, {"vd": (vs2[1], vs2[1])}, avoid=cand_used)
        await bench.evaluate(cand, chan, many, label="many actives, one conflict")
    # Rejections take precedence over hazards.
    await bench.evaluate(model.encode(**dict(base_cmd, vd_head=101)), chan,
                         {other: holder_command(place, nreg, {"vd": vs1}, avoid=[vd, vs2])},
                         label="overlap beats hazard")
    await bench.evaluate(model.encode(**dict(base_cmd, rsvd_hi=1)), chan,
                         {other: holder_command(place, nreg, {"vd": vs1}, avoid=[vd, vs2])},
                         label="illegal beats hazard")
    for key in ("start/0", "wait/0", "reject/1", "reject/2", "reject/3", "reject/4", "reject/6"):
        assert bench.stats.get(key, 0) > 0, f"directed cases never produced {key}: {bench.stats}"
    dut._log.info(f"directed verdicts: {bench.stats}")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def random_candidates(dut):
    """Random candidates, windows and active commands against the reference;
    a few cases carry an upset and are retried on clean bits."""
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
        cand = spec_ranges(candidate)
        if rng.random() < 0.06 and cand["vd"] is not None:
            # Windows cut at the candidate's own ranges, exact or one off.
            saved_windows = dict(bench.windows[chan])
            sources = [r for r in (cand["vs1"], cand["vs2"]) if r is not None]
            span = (min(r[0] for r in sources), max(r[1] for r in sources))
            await bench.write_window(chan, 0, *random_window(rng, bench.nreg, span))
            await bench.write_window(chan, 1, *random_window(rng, bench.nreg, cand["vd"]))
        active = random_active(rng, bench, candidate, chan)
        ecc_err = rng.random() < 0.02
        # Rarely the candidate's own channel is marked active as well: its
        # head is the candidate itself, which must then be a command that
        # could run.
        if rng.random() < 0.025 and not ecc_err and holder_ok(candidate, bench.nreg):
            active[chan] = candidate
        query = None
        used = [r for c in active.values() for r in spec_ranges(c).values() if r is not None]
        if used and rng.random() < 0.5:
            target = rng.choice(used)
            query = max(0, min(REG_SPACE - 1, rng.choice([target[0], target[1], target[0] - 1,
                                                          target[1] + 1])))
        upset = random_upset(rng, bench, candidate, chan, active, {}, ecc_err)
        await bench.evaluate(candidate, chan, active, ecc_err=ecc_err, query=query,
                             label=f"random case {index}", upset=upset)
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




@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def reserved_ranges(dut):
    """Older reservations hold a candidate back like active commands (a
    source on a reserved vd, a vd on any reserved range), never decide a
    rejection, and stay out of the pool-window query; random masks and ranges
    against the reference."""
    bench = CheckerBench(dut)
    await bench.start()
    random.seed(21)
    nreg = bench.nreg
    chan = min(2, bench.channels - 1)
    other = (chan + 1) % bench.channels
    base_cmd = dict(opcode=model.OP_ADD, count=16 * 8, vd_head=40, vs1_head=100, vs2_head=200)
    cand = model.encode(**base_cmd)
    vd, vs1, vs2 = (40, 55), (100, 115), (200, 215)
    cand_used = [vd, vs1, vs2]
    place = random.Random(22 + bench.stimulus_seed)
    # One reservation at every edge of every candidate range, each reserved
    # operand: the same verdict as if it were active, and no query hit.
    for target in (vd, vs1, vs2):
        for other_name in ("vd", "vs1", "vs2"):
            for label, placed in [("exact", target), ("touch tail", (target[1], target[1] + 3)),
                                  ("touch head", (target[0] - 3, target[0])),
                                  ("past tail", (target[1] + 1, target[1] + 4)),
                                  ("before head", (target[0] - 4, target[0] - 1)),
                                  ("cover", (target[0] - 1, target[1] + 1))]:
                holder = holder_command(place, nreg, {other_name: placed}, avoid=cand_used)
                for query in (placed[0], placed[1]):
                    await bench.evaluate(cand, chan, {}, reserved={other: holder}, query=query,
                                         label=f"reserved {other_name} {label} vs {target}")
    # Rejections come first: a reservation never turns a rejection into WAIT.
    for bad, err in ((dict(base_cmd, vd_head=101), "overlap"), (dict(base_cmd, rsvd_hi=1), "illegal"),
                     (dict(base_cmd, vd_head=nreg - 1), "range")):
        await bench.evaluate(model.encode(**bad), chan, {},
                             reserved={other: holder_command(place, nreg, {"vd": vs1, "vs1": vd,
                                                                           "vs2": None})},
                             label=f"{err} beats a reservation")
    # A reservation and an active command side by side; only the active one
    # answers the query.
    if bench.channels > 2:
        third = (chan + 2) % bench.channels
        for query in (vs1[0], nreg - 2):
            await bench.evaluate(cand, chan, {third: holder_command(place, nreg,
                                                                    {"vd": (nreg - 2, nreg - 2)},
                                                                    avoid=cand_used + [(vs1[0], vs1[0])])},
                                 reserved={other: holder_command(place, nreg, {"vd": vs1},
                                                                 avoid=[vd, vs2])},
                                 query=query, label="reserved and active")
    # Every channel but the candidate reserved, none conflicting: start.
    many = {c: holder_command(place, nreg, {"vd": (nreg - 1 - c, nreg - 1 - c),
                                            "vs1": (nreg - 20, nreg - 12), "vs2": None})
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
        used = [r for c in list(active.values()) + list(reserved.values())
                for r in spec_ranges(c).values() if r is not None]
        if used and rng.random() < 0.6:
            target = rng.choice(used)
            query = max(0, min(REG_SPACE - 1, rng.choice([target[0], target[1], target[0] - 1,
                                                          target[1] + 1])))
        ecc_err = rng.random() < 0.02
        upset = random_upset(rng, bench, candidate, cand_chan, active, reserved, ecc_err)
        await bench.evaluate(candidate, cand_chan, active, ecc_err=ecc_err, query=query,
                             reserved=reserved, label=f"random reserved case {index}", upset=upset)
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
        ranges = spec_ranges(cand)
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
    place = random.Random(42 + bench.stimulus_seed)
    for cand_label, cand in (("gather", gather), ("scatter", scatter), ("add", adder)):
        cand_ranges = spec_ranges(cand)
        cand_used = [r for r in cand_ranges.values() if r is not None]
        for holder_label, holder in (("gather", gather), ("scatter", scatter), ("add", adder)):
            holder_ranges = spec_ranges(holder)
            holder_op = spec_fields(holder)["opcode"]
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
                        # A command of the holder's operation with that
                        # operand there, its others off the candidate's ranges.
                        placed = holder_command(place, nreg, {name: (head, head + length)},
                                                avoid=cand_used, opcode=holder_op)
                        label = f"{cand_label} {mine_name} vs {holder_label} {name} {shift_label}"
                        await bench.evaluate(cand, chan, {other: placed}, label=f"{label} active")
                        await bench.evaluate(cand, chan, {}, reserved={other: placed},
                                             label=f"{label} reserved")
    # A scatter with s = 0 writes nothing: a reader of its vd head never waits.
    holder = gs(model.OP_SCATTER, scalar=0, vd_head=100, vs1_head=100)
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
    never from the head on the pick lines, with bubbles (no pick) between.
    Heads of running and reserved commands hold while they are compared
    against (a reservation may be picked again, as the same command); any
    head may be dirty for a cycle and a tail or candidate register bit may
    flip, each check cancelled exactly when the reference says so."""
    bench = CheckerBench(dut)
    await bench.start()
    rng = random.Random(53 + bench.nreg + bench.channels + bench.stimulus_seed)
    random.seed(54 + bench.stimulus_seed)
    channels = bench.channels
    pending = None   # candidate picked last cycle, checked in this one
    before = None    # (fixed heads, dirty) of last cycle
    checked = 0

    def scope_of(item):
        return {c: h for c, h in list(item["active"].items()) + list(item["reserved"].items())}

    for index in range(5000):
        item = None
        banned = set()
        if pending is not None:
            banned = {pending["chan"]} | set(pending["active"])
        pickable = [c for c in range(channels) if c not in banned]
        # Every channel running or under check: nothing to pick.
        if rng.random() >= 0.2 and pickable:
            chan = rng.choice(pickable)
            if pending is not None and chan in pending["reserved"]:
                cmd = pending["reserved"][chan]   # a waiting channel picked again
            else:
                pick = rng.random()
                if pick < 0.4:
                    cmd = laid_out_command(rng, bench.nreg)
                elif pick < 0.7:
                    cmd = laid_out_gs(rng, bench.nreg)
                else:
                    cmd = random_command(rng, bench.nreg)
            carry = scope_of(pending) if pending is not None else {}
            exclude = {pending["chan"]} if pending is not None else set()
            active = random_active(rng, bench, cmd, chan, exclude=exclude)
            active = {c: carry.get(c, h) for c, h in active.items()}
            reserved = {}
            if rng.random() < 0.4:
                reserved = random_reserved(rng, bench, cmd, chan, active)
                reserved = {c: carry.get(c, h) for c, h in reserved.items() if c not in exclude}
            ecc = rng.random() < 0.02
            item = {"cmd": cmd, "chan": chan, "active": active, "reserved": reserved, "ecc": ecc,
                    "own_flip": raw_upset(rng, True) if ecc else 0}
        fixed = [random.getrandbits(CMD_BITS) for _ in range(channels)]
        dirty = 0
        flips = {}
        for c in range(channels):
            if rng.random() < 0.01:
                dirty |= 1 << c
                flips[c] = raw_upset(rng)
        for held in (pending, item):
            if held is None:
                continue
            for c, h in scope_of(held).items():
                fixed[c] = h
            fixed[held["chan"]] = held["cmd"]
            dirty &= ~(1 << held["chan"])
            flips.pop(held["chan"], None)
            if held["ecc"]:
                # An uncorrectable head stays dirty.
                dirty |= 1 << held["chan"]
                flips[held["chan"]] = held["own_flip"]
        bench.drive_heads(fixed, dirty, flips)
        bench.drive_pick_lines(item["chan"] if item else None)
        flipped = {"tails": set(), "cand": False}
        if pending is None:
            bench.drive_idle_check()
        else:
            query = rng.randrange(REG_SPACE if rng.random() < 0.1 else bench.nreg)
            pending["query"] = query
            bench.drive_check_lines(pending["chan"], pending["active"], pending["reserved"],
                                    pending["ecc"], query)
            if rng.random() < 0.01:
                victim = rng.randrange(channels)
                bench.flip_tails(victim, rng.randrange(bench.tails_w))
                flipped["tails"].add(victim)
            if rng.random() < 0.005:
                bench.flip_cand(rng.choice(bench.cand_flip_bits(pending["cmd"], pending["ecc"])))
                flipped["cand"] = True
        await ReadOnly()
        if pending is None:
            assert VERDICT.get(int(dut.chk_sched_verdict_o.value)) == "wait", (
                f"step {index}: verdict without a candidate under check")
            assert int(dut.chk_sched_cancel_o.value) == 0, f"step {index}: cancel without a check"
        else:
            result = bench.compare(pending, before, (fixed, dirty), flipped,
                                   f"back-to-back step {index}")
            if result[0] != "cancel":
                checked += 1
        await FallingEdge(dut.clk_i)
        before = (fixed, dirty)
        pending = item
    dut.sched_chk_valid_i.value = 0
    bench.drive_no_pick()
    dut._log.info(f"back-to-back verdicts over {checked} checks: {bench.stats}")
    assert checked > 3500, f"only {checked} candidates checked"
    for key in ("start/0", "wait/0", "reject/1", "reject/2", "reject/4", "cancelled"):
        assert bench.stats.get(key, 0) > 50, f"back-to-back cases produced few {key}: {bench.stats}"


def free_register(nreg, commands):
    """A register in no range of the given commands."""
    taken = [r for c in commands for r in spec_ranges(c).values() if r is not None]
    for reg in range(nreg - 1, -1, -1):
        if not any(r[0] <= reg <= r[1] for r in taken):
            return reg
    raise AssertionError("bench: no free register")


@cocotb.test(timeout_time=MAX_CYCLES * CLOCK_NS, timeout_unit="ns")
async def cancel_and_retry(dut):
    """The dirty-head rules of the start checks: a check is cancelled (no
    START, REJECT or WAIT applies) when a running or older reserved command
    it compares against has a dirty head in the check cycle, had one in the
    pick cycle (stale tails), stays dirty, or has a flipped tail-register bit
    (every bit), or when the candidate register has a flipped bit; the check
    picked again on clean bits gives the reference verdict. Upsets on
    channels outside the check, and the candidate's own head dirty in the
    check cycle (its decode was registered from clean bits), cancel nothing.
    An uncorrectable candidate is picked and rejected CMD_ECC. The pool
    window query counts an active command whose ranges are not known good
    as a hit, and ignores a dirty reservation."""
    bench = CheckerBench(dut)
    await bench.start()
    random.seed(61 + bench.stimulus_seed)
    place = random.Random(62 + bench.stimulus_seed)
    nreg = bench.nreg
    chan = min(2, bench.channels - 1)
    other = (chan + 1) % bench.channels
    third = (chan + 2) % bench.channels
    base_cmd = dict(opcode=model.OP_ADD, count=16 * 8, vd_head=40, vs1_head=100, vs2_head=200)
    cand = model.encode(**base_cmd)
    vd, vs1, vs2 = (40, 55), (100, 115), (200, 215)
    cand_used = [vd, vs1, vs2]
    conflict = holder_command(place, nreg, {"vd": (vs1[0] + 2, vs1[0] + 4)}, avoid=[vd, vs2])
    clear = holder_command(place, nreg, {"vd": (nreg - 1, nreg - 1)}, avoid=cand_used)
    for holder_label, holder in (("conflicting", conflict), ("clear", clear)):
        for role in ("active", "reserved"):
            scope = {other: holder}
            act = scope if role == "active" else {}
            res = scope if role == "reserved" else {}
            label = f"{holder_label} {role}"
            far = free_register(nreg, [cand, holder])
            for query in (far, spec_ranges(holder)["vd"][0]):
                for kind, cycles in (("dirty", 1), ("stale", 1), ("persist", 3)):
                    await bench.evaluate(cand, chan, act, reserved=res, query=query,
                                         upset=(kind, other, cycles), label=f"{label} {kind}")
            for bit in range(bench.tails_w):
                await bench.evaluate(cand, chan, act, reserved=res, query=far,
                                     upset=("tails", other, 1, bit), label=f"{label} tail bit {bit}")
            await bench.evaluate(cand, chan, act, reserved=res, query=far, upset=("own", chan, 1),
                                 label=f"{label} own head dirty")
            if bench.channels > 2:
                for kind in ("idle_dirty", "idle_tails"):
                    await bench.evaluate(cand, chan, act, reserved=res, query=far,
                                         upset=(kind, third, 1), label=f"{label} {kind}")
    # A dirty compared head cancels rejections too, CMD_ECC included.
    for bad_label, bad, ecc in (("illegal", dict(base_cmd, rsvd_hi=1), False),
                                ("range", dict(base_cmd, vd_head=nreg - 1), False),
                                ("window", dict(base_cmd, vd_head=40), False),
                                ("overlap", dict(base_cmd, vd_head=101), False),
                                ("ecc", base_cmd, True)):
        if bad_label == "window":
            await bench.write_window(chan, 1, 41, 55)
        for kind in ("dirty", "stale"):
            await bench.evaluate(model.encode(**bad), chan, {other: conflict}, ecc_err=ecc,
                                 upset=(kind, other, 1), label=f"{bad_label} {kind}")
        if bad_label == "window":
            await bench.write_window(chan, 1, 0, nreg - 1)
    # The candidate register: every bit that can be planted.
    for bit in bench.cand_flip_bits(cand, False):
        await bench.evaluate(cand, chan, {other: conflict}, upset=("cand", bit, 1),
                             label=f"candidate bit {bit}")
    for bit in bench.cand_flip_bits(cand, True):
        await bench.evaluate(cand, chan, {}, ecc_err=True, upset=("cand", bit, 1),
                             label=f"ecc candidate bit {bit}")
    # An uncorrectable candidate, its raw head dirty in both cycles: CMD_ECC.
    for _ in range(8):
        await bench.evaluate(cand, chan, {other: clear}, ecc_err=True, label="uncorrectable candidate")
    # Several compared channels, one of them dirty.
    if bench.channels > 3:
        many = {c: holder_command(place, nreg, {"vd": (nreg - 1 - c, nreg - 1 - c)}, avoid=cand_used)
                for c in range(bench.channels) if c != chan}
        for victim in many:
            await bench.evaluate(cand, chan, {c: h for c, h in many.items() if c % 2},
                                 reserved={c: h for c, h in many.items() if not c % 2},
                                 upset=("dirty", victim, 1), label=f"many, channel {victim} dirty")
    # A correctable dirty candidate head is not picked (the scheduler holds
    # the pick): no check in that cycle, the candidate picked on clean bits.
    bench.drive_heads(bench.pick_heads(cand, chan, {other: conflict}), 1 << chan,
                      {chan: 1 << 9})
    bench.drive_pick_lines(None)
    bench.drive_idle_check()
    await ReadOnly()
    assert VERDICT.get(int(dut.chk_sched_verdict_o.value)) == "wait"
    assert int(dut.chk_sched_cancel_o.value) == 0
    await FallingEdge(dut.clk_i)
    await bench.evaluate(cand, chan, {other: conflict}, label="picked after its dirty cycle")
    dut._log.info(f"cancel verdicts: {bench.stats}")
    for key in ("upset dirty", "upset stale", "upset persist", "upset tails", "upset cand",
                "upset own", "cancelled", "start/0", "wait/0", "reject/1", "reject/2",
                "reject/3", "reject/4", "reject/6", "query hit on unknown-good ranges only"):
        assert bench.stats.get(key, 0) > 0, f"never saw {key}: {bench.stats}"
