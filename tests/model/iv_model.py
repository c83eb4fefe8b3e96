"""Reference model of iron-vector, written from the specification alone.

Pure functions for the command format, operand ranges, start checks, the
results of one command and the write units and port slots of gather and
scatter, plus Engine: the whole block as the bus sees it.
"""
import random
from collections import deque
from dataclasses import dataclass, fields as dc_fields

# Opcodes, error codes and channel states, as in the command format and the
# status tables of the specification.
OP_ADD, OP_SUB, OP_MUL, OP_AXPY, OP_DOT, OP_GATHER, OP_SCATTER = range(1, 8)
ELEMENTWISE_OPS = (OP_ADD, OP_SUB, OP_MUL, OP_AXPY)
OP_NAMES = {OP_ADD: "ADD", OP_SUB: "SUB", OP_MUL: "MUL", OP_AXPY: "AXPY",
            OP_DOT: "DOT", OP_GATHER: "GATHER", OP_SCATTER: "SCATTER"}

ERR_NONE, ERR_ILLEGAL, ERR_RANGE, ERR_WINDOW, ERR_OVERLAP = 0, 1, 2, 3, 4
ERR_UNCORRECTABLE, ERR_CMD_ECC = 5, 6
ERR_GS_PARITY, ERR_ACC_ECC = 7, 8

CH_IDLE, CH_WAITING, CH_ACTIVE, CH_ABORTING, CH_HALTED = range(5)

FLAG_GATHER_OOR = 1 << 0
FLAG_SCATTER_OOR = 1 << 1

IRQ_DONE, IRQ_ERROR, IRQ_FLAG = 1 << 0, 1 << 1, 1 << 2

VLEN = 64
WORD_MASK = (1 << VLEN) - 1
REG_FIELD_BITS = 13
INDEX_BITS = 16  # gather/scatter indices are unsigned 16-bit for both widths

# Command field layout: name -> (lsb, width).
FIELD_LAYOUT = {
    "opcode": (0, 6),
    "ew16": (6, 1),
    "sf": (7, 1),
    "vd_head": (8, 13),
    "vs1_head": (21, 13),
    "vs2_head": (34, 13),
    "rsvd_lo": (47, 9),
    "tag": (56, 8),
    "count": (64, 24),
    "rsvd_hi": (88, 8),
    "scalar": (96, 32),
}


@dataclass
class Command:
    opcode: int = 0
    ew16: int = 0
    sf: int = 0
    vd_head: int = 0
    vs1_head: int = 0
    vs2_head: int = 0
    rsvd_lo: int = 0
    tag: int = 0
    count: int = 0
    rsvd_hi: int = 0
    scalar: int = 0

    def to_int(self):
        return encode(self)

    @property
    def ew(self):
        return 16 if self.ew16 else 8

    @property
    def lanes(self):
        return VLEN // self.ew


def decode(cmd):
    """128-bit command word -> Command."""
    if isinstance(cmd, Command):
        return cmd
    values = {name: (cmd >> lsb) & ((1 << width) - 1)
              for name, (lsb, width) in FIELD_LAYOUT.items()}
    return Command(**values)


def encode(cmd=None, **fields):
    """Command (or keyword fields, missing ones zero) -> 128-bit command word.

    Fields given as keywords override those of `cmd`. A value wider than its
    field is an error, not silently truncated.
    """
    values = {f.name: 0 for f in dc_fields(Command)}
    if cmd is not None:
        values.update({f.name: getattr(cmd, f.name) for f in dc_fields(Command)})
    values.update(fields)
    word = 0
    for name, (lsb, width) in FIELD_LAYOUT.items():
        value = int(values[name])
        if value < 0 or value >> width:
            raise ValueError(f"{name}={value} does not fit {width} bits")
        word |= value << lsb
    return word


def _regs_for(elements, elem_bits):
    """Registers covered by `elements` elements of `elem_bits` bits."""
    per_reg = VLEN // elem_bits
    return -(-elements // per_reg)


def _group(head, elements, elem_bits):
    """(head, tail) of a group; tail may lie past the pool (RANGE decides)."""
    if elements == 0:
        return None
    return (head, head + _regs_for(elements, elem_bits) - 1)


def ranges(cmd, nreg=None):
    """Operand ranges of a command, per the specification's operand table.

    Returns {'vd', 'vs1', 'vs2'} -> (head, tail) or None (operand not used, or
    empty). A zero count has no ranges at all. Tails are not clipped: a tail
    at or past NREG (or past 13 bits) is what the RANGE rule rejects. `nreg`
    is accepted for symmetry with check() and does not change the ranges.
    """
    del nreg
    fields = decode(cmd)
    none = {"vd": None, "vs1": None, "vs2": None}
    if fields.count == 0 or fields.opcode not in OP_NAMES:
        return none
    ew = fields.ew
    if fields.opcode in ELEMENTWISE_OPS:
        vs2 = None if (fields.sf and fields.opcode != OP_AXPY) else _group(fields.vs2_head, fields.count, ew)
        return {"vd": _group(fields.vd_head, fields.count, ew),
                "vs1": _group(fields.vs1_head, fields.count, ew),
                "vs2": vs2}
    if fields.opcode == OP_DOT:
        return {"vd": (fields.vd_head, fields.vd_head),
                "vs1": _group(fields.vs1_head, fields.count, ew),
                "vs2": None if fields.sf else _group(fields.vs2_head, fields.count, ew)}
    if fields.opcode == OP_GATHER:
        return {"vd": _group(fields.vd_head, fields.count, ew),
                "vs1": _group(fields.vs1_head, fields.scalar, ew),
                "vs2": _group(fields.vs2_head, fields.count, INDEX_BITS)}
    # SCATTER
    return {"vd": _group(fields.vd_head, fields.scalar, ew),
            "vs1": _group(fields.vs1_head, fields.count, ew),
            "vs2": _group(fields.vs2_head, fields.count, INDEX_BITS)}


def overlaps(first, second):
    """Two inclusive ranges (or None) share a register."""
    if first is None or second is None:
        return False
    return first[0] <= second[1] and second[0] <= first[1]


def _inside(rng, window):
    base, limit = window
    return base <= rng[0] and rng[1] <= limit


def is_illegal(cmd):
    fields = decode(cmd)
    if fields.opcode not in OP_NAMES:
        return True
    if fields.rsvd_lo or fields.rsvd_hi:
        return True
    if fields.sf and fields.opcode in (OP_AXPY, OP_GATHER, OP_SCATTER):
        return True
    return False


def check(cmd, chan, windows, active, nreg, ecc_err=False, reserved=None):
    """Start check of one candidate: (verdict, err).

    windows: {'rd': (base, limit), 'wr': (base, limit)} of the candidate's
    channel (inclusive). active: {chan: ranges-dict} of active commands; the
    candidate's own channel is ignored if present. reserved: {chan:
    ranges-dict} of the waiting commands whose reservation is older than the
    candidate's; they hold the candidate back exactly as active commands do,
    and play no part in any other rule. verdict is 'start', 'reject' or
    'wait'; err is the rejection code (0 unless rejected).
    """
    if ecc_err:
        return "reject", ERR_CMD_ECC
    if is_illegal(cmd):
        return "reject", ERR_ILLEGAL
    fields = decode(cmd)
    rng = ranges(fields, nreg)
    used = [r for r in rng.values() if r is not None]
    if not used:
        return "start", ERR_NONE
    # RANGE: past the pool, or past the 13-bit register field.
    for r in used:
        if r[1] >= nreg or r[1] + 1 > (1 << REG_FIELD_BITS):
            return "reject", ERR_RANGE
    # WINDOW
    if rng["vd"] is not None and not _inside(rng["vd"], windows["wr"]):
        return "reject", ERR_WINDOW
    for name in ("vs1", "vs2"):
        if rng[name] is not None and not _inside(rng[name], windows["rd"]):
            return "reject", ERR_WINDOW
    # OVERLAP inside the command
    vd = rng["vd"]
    if fields.opcode in ELEMENTWISE_OPS:
        for name in ("vs1", "vs2"):
            src = rng[name]
            if src is not None and src[0] != vd[0] and overlaps(vd, src):
                return "reject", ERR_OVERLAP
    elif fields.opcode in (OP_GATHER, OP_SCATTER):
        if overlaps(vd, rng["vs1"]) or overlaps(vd, rng["vs2"]):
            return "reject", ERR_OVERLAP
    # Hazards against other channels' active commands and older reservations
    holders = list(active.items()) + list((reserved or {}).items())
    for other_chan, other in holders:
        if other_chan == chan or other is None:
            continue
        for name in ("vs1", "vs2"):
            if overlaps(rng[name], other.get("vd")):
                return "wait", ERR_NONE
        for name in ("vd", "vs1", "vs2"):
            if overlaps(vd, other.get(name)):
                return "wait", ERR_NONE
    return "start", ERR_NONE


# ---------------------------------------------------------------------------
# Element access and arithmetic
# ---------------------------------------------------------------------------
def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def get_element(pool, head, index, elem_bits):
    per_reg = VLEN // elem_bits
    word = pool[head + index // per_reg]
    return (word >> ((index % per_reg) * elem_bits)) & ((1 << elem_bits) - 1)


def set_lane(word, lane, elem_bits, value):
    shift = lane * elem_bits
    mask = ((1 << elem_bits) - 1) << shift
    return (word & ~mask & WORD_MASK) | ((value << shift) & mask)


def pack_elements(values, elem_bits):
    """Little-endian lane packing of a list of element values into words."""
    per_reg = VLEN // elem_bits
    words = []
    for start in range(0, len(values), per_reg):
        word = 0
        for lane, value in enumerate(values[start:start + per_reg]):
            word = set_lane(word, lane, elem_bits, value & ((1 << elem_bits) - 1))
        words.append(word)
    return words


def unpack_elements(words, elem_bits, count=None, signed=True):
    per_reg = VLEN // elem_bits
    out = []
    for word in words:
        for lane in range(per_reg):
            value = (word >> (lane * elem_bits)) & ((1 << elem_bits) - 1)
            out.append(to_signed(value, elem_bits) if signed else value)
    return out if count is None else out[:count]


@dataclass
class Outcome:
    """Result of running one accepted command on a pool."""
    writes: list          # (addr, new_word) in step order
    flags: int            # FLAG_GATHER_OOR | FLAG_SCATTER_OOR
    aborted: bool         # an uncorrectable operand was read
    written: int          # destination registers (scatter: elements) written
    err: int = ERR_NONE   # the abort's code: UNCORRECTABLE, GS_PARITY or ACC_ECC


def run_command(cmd, pool, poisoned=frozenset(), parity=None, acc_upset_bits=0):
    """Run an accepted command on `pool` (not modified).

    `poisoned` holds register addresses whose stored word is uncorrectable: a
    step that reads one aborts the command, and nothing from that step on is
    written. GATHER and SCATTER follow gs_trace(): the cut is the write unit
    that needs the first poisoned index, source or merge word, or the entry
    `parity` (a GsParityHit), and flags and WRITTEN come from the write units
    before it. `acc_upset_bits` flipped in a DOT's partial accumulator between
    two of its slices: one is corrected on use (the result is unchanged), two
    abort the DOT before its one write (ACC_ECC, nothing written).
    """
    fields = decode(cmd)
    ew = fields.ew
    per_reg = fields.lanes
    emask = (1 << ew) - 1
    scalar_elem = to_signed(fields.scalar, ew)
    if fields.count == 0:
        return Outcome([], 0, False, 0)

    if fields.opcode in ELEMENTWISE_OPS:
        nregs = _regs_for(fields.count, ew)
        last_partial = fields.count % per_reg != 0
        same_source = fields.vs1_head == fields.vs2_head and not fields.sf
        uses_vs2 = not fields.sf or fields.opcode == OP_AXPY
        writes = []
        for step in range(nregs):
            reads = [fields.vs1_head + step]
            if uses_vs2 and not same_source:
                reads.append(fields.vs2_head + step)
            if step == nregs - 1 and last_partial:
                reads.append(fields.vd_head + step)
            if any(addr in poisoned for addr in reads):
                return Outcome(writes, 0, True, step, ERR_UNCORRECTABLE)
            word = pool[fields.vd_head + step]
            for lane in range(per_reg):
                index = step * per_reg + lane
                if index >= fields.count:
                    break
                first = to_signed(get_element(pool, fields.vs1_head, index, ew), ew)
                if fields.opcode == OP_AXPY:
                    second = to_signed(get_element(pool, fields.vs2_head, index, ew), ew)
                    result = scalar_elem * first + second
                else:
                    second = scalar_elem if fields.sf else to_signed(
                        get_element(pool, fields.vs2_head, index, ew), ew)
                    if fields.opcode == OP_ADD:
                        result = first + second
                    elif fields.opcode == OP_SUB:
                        result = first - second
                    else:
                        result = first * second
                word = set_lane(word, lane, ew, result & emask)
            writes.append((fields.vd_head + step, word))
        return Outcome(writes, 0, False, nregs)

    if fields.opcode == OP_DOT:
        nregs = _regs_for(fields.count, ew)
        for step in range(nregs):
            reads = [fields.vs1_head + step]
            if not fields.sf and fields.vs2_head != fields.vs1_head:
                reads.append(fields.vs2_head + step)
            if any(addr in poisoned for addr in reads):
                return Outcome([], 0, True, 0, ERR_UNCORRECTABLE)
        if acc_upset_bits >= 2:
            return Outcome([], 0, True, 0, ERR_ACC_ECC)
        total = 0
        for index in range(fields.count):
            first = to_signed(get_element(pool, fields.vs1_head, index, ew), ew)
            second = scalar_elem if fields.sf else to_signed(get_element(pool, fields.vs2_head, index, ew), ew)
            total += first * second
        assert -(1 << 47) <= total < (1 << 47), "48-bit accumulator bound"
        return Outcome([(fields.vd_head, total & WORD_MASK)], 0, False, 1)

    if fields.opcode in (OP_GATHER, OP_SCATTER):
        trace = gs_trace(fields, pool, poisoned, parity)
        err = ERR_NONE
        if trace.aborted:
            err = ERR_GS_PARITY if trace.cause == "parity" else ERR_UNCORRECTABLE
        return Outcome([(entry.addr, entry.word) for entry in trace.entries if entry.write],
                       trace.flags, trace.aborted, trace.written, err)

    raise ValueError(f"opcode {fields.opcode} has no execution")


# ---------------------------------------------------------------------------
# Gather and scatter: write units, entries, port slots
# ---------------------------------------------------------------------------
INDEX_LANES = VLEN // INDEX_BITS   # indices per index word
WQ_DEPTH = 8                       # write queue entries (one credit each)
GS_FWD_RUNS = WQ_DEPTH - 1         # write units whose words a merge read forwards
GS_IDLE_CYCLES = 24                # port idle cycles a lone gather/scatter may add


@dataclass
class GsEntry:
    """One write-queue entry of a gather or scatter, in commit order.

    addr is the destination register (None for an entry without a write);
    wr_inc is what the entry adds to WRITTEN when written (gather 1, scatter
    the elements it covers); first and end are the elements it covers. The
    abort marker is {write False, last True, aborted True} and counts nothing.
    """
    addr: object
    word: int
    write: bool
    wr_inc: int
    flags: int
    last: bool
    aborted: bool
    first: int
    end: int


@dataclass
class GsSlots:
    """Port slots of one gather or scatter run alone on the engine."""
    index_reads: int = 0
    source_reads: int = 0
    dest_reads: int = 0
    writes: int = 0

    @property
    def total(self):
        return self.index_reads + self.source_reads + self.dest_reads + self.writes


@dataclass
class GsTrace:
    """Entries of a gather or scatter and what they add up to.

    slots counts the reads and writes of the whole command and is None when
    the command aborted (how far reads run ahead of an abort is timing).
    source_addrs and dest_addrs list the source and destination (tail or
    merge) reads in walk order, without poison; forwarded counts the scatter
    merge bases taken from the forwarding window. cause is what aborted the
    command: 'poison' (an uncorrectable pool word), 'parity' (the queue entry
    of a GsParityHit) or None.
    """
    entries: list
    flags: int
    aborted: bool
    written: int
    slots: object
    source_addrs: list
    dest_addrs: list
    forwarded: int
    cause: object = None


GS_PARITY_KINDS = ("index", "source", "dest", "forward", "element")


@dataclass(frozen=True)
class GsParityHit:
    """One gather/scatter queue entry with a parity error, named by what it holds.

    The specification treats it as an uncorrectable read of that word: the
    write unit that needs it becomes the abort marker. kind and number:

    * 'index': index word `number` of the command (indices 4 number to
      4 number + 3), as a poisoned index word;
    * 'source': the `number`-th source read of the walk (GsTrace.source_addrs
      order; scatter: source register `number`), as a poisoned source word;
    * 'dest': the `number`-th destination read (GsTrace.dest_addrs order: the
      gather tail, a scatter merge read), as a poisoned old word;
    * 'forward': the base word of the `number`-th forwarded scatter merge;
    * 'element': a descriptor or assembled word of the write unit whose
      elements include element `number` (gather: its destination register;
      scatter: the entry covering it).

    Unlike a poisoned pool word it lives in the unit only: the pool stays
    clean and a later run of the same command reads good words.
    """
    kind: str
    number: int

    def __post_init__(self):
        if self.kind not in GS_PARITY_KINDS:
            raise ValueError(f"parity hit kind {self.kind!r} not in {GS_PARITY_KINDS}")
        if self.number < 0:
            raise ValueError(f"parity hit number {self.number} is negative")

    def hits(self, kind, number):
        return self.kind == kind and self.number == number


def gs_index(pool, head, element):
    """Unsigned 16-bit index `element` of the index vector at `head`."""
    return get_element(pool, head, element, INDEX_BITS)


def _gs_marker(element):
    return GsEntry(None, 0, False, 0, 0, True, True, element, element)


def _gather_trace(fields, pool, poisoned, parity):
    lanes = fields.lanes
    count = fields.count
    limit = fields.scalar
    nregs = _regs_for(count, fields.ew)
    entries, source_addrs, dest_addrs = [], [], []
    previous_source = None
    cause = None
    for reg in range(nregs):
        first, end = reg * lanes, min(reg * lanes + lanes, count)
        dest = fields.vd_head + reg
        partial = end - first < lanes
        # A partial last register keeps its old lanes past the count.
        word = pool[dest] if partial else 0
        flags = 0
        for element in range(first, end):
            if fields.vs2_head + element // INDEX_LANES in poisoned:
                cause = "poison"
                break
            if parity.hits("index", element // INDEX_LANES):
                cause = "parity"
                break
            index = gs_index(pool, fields.vs2_head, element)
            if index >= limit:
                flags |= FLAG_GATHER_OOR
                value = 0
            else:
                source = fields.vs1_head + index // lanes
                # One read per change of source word along the walk; an
                # out-of-range element neither reads nor breaks the sequence.
                if source != previous_source:
                    source_addrs.append(source)
                    previous_source = source
                if source in poisoned:
                    cause = "poison"
                    break
                if parity.hits("source", len(source_addrs) - 1):
                    cause = "parity"
                    break
                value = get_element(pool, fields.vs1_head, index, fields.ew)
            word = set_lane(word, element - first, fields.ew, value)
        if cause is None and partial:
            dest_addrs.append(dest)
            if dest in poisoned:
                cause = "poison"
            elif parity.hits("dest", len(dest_addrs) - 1):
                cause = "parity"
        if cause is None and parity.kind == "element" and first <= parity.number < end:
            cause = "parity"
        if cause is not None:
            entries.append(_gs_marker(first))
            break
        entries.append(GsEntry(dest, word, True, 1, flags, reg == nregs - 1, False, first, end))
    return _gs_finish(entries, cause, fields.count, source_addrs, dest_addrs, 0)


def _scatter_trace(fields, pool, poisoned, parity):
    lanes = fields.lanes
    count = fields.count
    limit = fields.scalar
    full_mask = (1 << lanes) - 1
    entries, source_addrs, dest_addrs = [], [], []
    image = {}                   # words this command has written so far
    live_poison = set(poisoned)  # a word written by the command is clean again
    window = deque(maxlen=GS_FWD_RUNS)
    forwarded = 0
    entry_first = 0
    entry_flags = 0
    run_addr = None
    run_word = 0
    run_mask = 0
    cause = None

    def close_run(end):
        """Commit the open run as a write unit; the abort cause if the unit
        needs a poisoned word or a parity-hit entry, else None."""
        nonlocal forwarded
        if run_mask == full_mask:
            base = 0
        elif run_addr in window:
            base = image[run_addr]
            forwarded += 1
            if parity.hits("forward", forwarded - 1):
                return "parity"
        else:
            dest_addrs.append(run_addr)
            if run_addr in live_poison:
                return "poison"
            if parity.hits("dest", len(dest_addrs) - 1):
                return "parity"
            base = image.get(run_addr, pool[run_addr])
        if parity.kind == "element" and entry_first <= parity.number < end:
            return "parity"
        word = base
        for lane in range(lanes):
            if run_mask >> lane & 1:
                word = set_lane(word, lane, fields.ew,
                                (run_word >> (lane * fields.ew)) & ((1 << fields.ew) - 1))
        entries.append(GsEntry(run_addr, word, True, end - entry_first, entry_flags,
                               end == count, False, entry_first, end))
        image[run_addr] = word
        live_poison.discard(run_addr)
        window.append(run_addr)
        return None

    for element in range(count):
        if element % lanes == 0:
            source_addrs.append(fields.vs1_head + element // lanes)
        # The walk reaching the first element of a poisoned index word poisons
        # the run open at that point (the index is unknown). A poisoned source
        # word poisons the run that holds its first element: an open run that
        # this element ends is still written.
        if element % INDEX_LANES == 0:
            if fields.vs2_head + element // INDEX_LANES in poisoned:
                cause = "poison"
                break
            if parity.hits("index", element // INDEX_LANES):
                cause = "parity"
                break
        index = gs_index(pool, fields.vs2_head, element)
        if element % lanes == 0:
            source_cause = None
            if fields.vs1_head + element // lanes in poisoned:
                source_cause = "poison"
            elif parity.hits("source", element // lanes):
                source_cause = "parity"
            if source_cause is not None:
                addr = fields.vd_head + index // lanes
                if index < limit and run_addr is not None and addr != run_addr:
                    closed = close_run(element)
                    if closed is None:
                        entry_first, entry_flags = element, 0
                    else:
                        source_cause = closed
                cause = source_cause
                break
        if index >= limit:
            entry_flags |= FLAG_SCATTER_OOR
            continue
        addr = fields.vd_head + index // lanes
        if run_addr is not None and addr != run_addr:
            cause = close_run(element)
            if cause is not None:
                break
            entry_first, entry_flags = element, 0
            run_addr = None
        if run_addr is None:
            run_addr, run_word, run_mask = addr, 0, 0
        lane = index % lanes
        run_word = set_lane(run_word, lane, fields.ew,
                            get_element(pool, fields.vs1_head, element, fields.ew))
        run_mask |= 1 << lane
    else:
        if run_addr is not None:
            cause = close_run(count)
        elif parity.kind == "element" and entry_first <= parity.number < count:
            cause = "parity"
        else:
            # No run holds the elements since the last entry (every element
            # out of range): an entry without a write ends the command.
            entries.append(GsEntry(None, 0, False, count - entry_first, entry_flags, True,
                                   False, entry_first, count))
    if cause is not None:
        entries.append(_gs_marker(entry_first))
    return _gs_finish(entries, cause, count, source_addrs, dest_addrs, forwarded)


def _gs_finish(entries, cause, count, source_addrs, dest_addrs, forwarded):
    aborted = cause is not None
    done = [entry for entry in entries if not entry.aborted]
    flags = 0
    for entry in done:
        flags |= entry.flags
    written = sum(entry.wr_inc for entry in done if entry.write)
    slots = None
    if not aborted:
        slots = GsSlots(index_reads=-(-count // INDEX_LANES),
                        source_reads=len(source_addrs),
                        dest_reads=len(dest_addrs),
                        writes=sum(1 for entry in entries if entry.write))
    return GsTrace(entries, flags, aborted, written, slots, source_addrs, dest_addrs, forwarded,
                   cause)


_NO_PARITY_HIT = GsParityHit("index", 1 << 30)   # an index word no command has


def gs_trace(cmd, pool, poisoned=frozenset(), parity=None):
    """Entries, flags, WRITTEN and slots of a GATHER or SCATTER run alone.

    `pool` is the pool at the command's start (not modified); `poisoned` the
    registers whose stored word is uncorrectable; `parity` a GsParityHit (one
    queue entry with a parity error) or None. Entries after the abort marker
    (committed ahead, leaving without a write) are timing and not listed.
    """
    fields = decode(cmd)
    if fields.opcode not in (OP_GATHER, OP_SCATTER):
        raise ValueError(f"opcode {fields.opcode} is not a gather or scatter")
    if fields.count == 0:
        return GsTrace([], 0, False, 0, GsSlots(), [], [], 0)
    hit = _NO_PARITY_HIT if parity is None else parity
    if fields.opcode == OP_GATHER:
        return _gather_trace(fields, pool, frozenset(poisoned), hit)
    return _scatter_trace(fields, pool, frozenset(poisoned), hit)


def gs_slot_count(cmd, pool):
    """The specification's S of a gather or scatter alone on the engine (GsSlots)."""
    return gs_trace(cmd, pool).slots


# Worst-case port slots of one register (gather: destination, scatter:
# source), keyed by (opcode, ew16), from the specification's slice paragraph.
GS_WORST_SLOTS = {(OP_GATHER, 1): 1 + 4 + 1 + 1, (OP_GATHER, 0): 2 + 8 + 1 + 1,
                  (OP_SCATTER, 1): 1 + 1 + 4 + 4, (OP_SCATTER, 0): 1 + 2 + 8 + 8}
GS_SLICE_FACTOR = 3


def gs_slice_budget(cmd, slice_steps=16):
    """Port slots of one gather or scatter slice: max(3 x SLICE, W)."""
    fields = decode(cmd)
    return max(GS_SLICE_FACTOR * slice_steps, GS_WORST_SLOTS[(fields.opcode, fields.ew16)])


def gs_cycle_bound(cmd, pool, scrub_interval=64):
    """Cycles from the CMD_HI acknowledge to DONE:
    S + ceil((S + 24) / (SCRUB_INTERVAL - 1)) + 24.

    The scrubber takes one slot per SCRUB_INTERVAL cycles of the command's
    whole duration T = S + scrub slots + 24, so the scrub term k satisfies
    k <= ceil(T / SCRUB_INTERVAL), which the term above bounds."""
    total = gs_slot_count(cmd, pool).total
    scrub = -(-(total + GS_IDLE_CYCLES) // (scrub_interval - 1))
    return total + scrub + GS_IDLE_CYCLES


# Index vectors for tests (lists of unsigned 16-bit indices).
def gs_indices_identity(count):
    return [element & 0xFFFF for element in range(count)]


def gs_indices_random(count, limit, seed):
    """`count` indices uniform in [0, limit), from a fixed seed."""
    rng = random.Random(seed)
    return [rng.randrange(limit) for _ in range(count)]


def gs_indices_all_equal(count, value):
    return [value & 0xFFFF] * count


def gs_indices_on_words(word_sequence, lanes, first_lane=0):
    """Element i hits word word_sequence[i], lanes in turn from first_lane."""
    return [(word * lanes + (first_lane + element) % lanes) & 0xFFFF
            for element, word in enumerate(word_sequence)]


def gs_indices_two_words(count, lanes, first_word=0, second_word=1):
    """Elements alternate between two words (a scatter run per element)."""
    words_hit = [first_word if element % 2 == 0 else second_word for element in range(count)]
    return [(word * lanes + (element // 2) % lanes) & 0xFFFF
            for element, word in enumerate(words_hit)]


def gs_index_words(indices):
    """Index vector -> index register words (four 16-bit indices a word)."""
    return pack_elements(list(indices), INDEX_BITS)


def gs_load(pool, head, values, elem_bits):
    """Store `values` as a group at `head` of a pool list (in place)."""
    for offset, word in enumerate(pack_elements(list(values), elem_bits)):
        pool[head + offset] = word


def execute(cmd, pool):
    """(writes, flags) of an accepted command on `pool` (a list of NREG words)."""
    outcome = run_command(cmd, pool)
    return outcome.writes, outcome.flags


# ---------------------------------------------------------------------------
# The block as the bus sees it
# ---------------------------------------------------------------------------
CHAN_PAGE = 0x100
GLOBAL_BASE = 0x0800
POOL_BASE = 0x1000

# Channel page offsets
CMD_LO, CMD_HI, STATUS, ERR_DETAIL = 0x00, 0x08, 0x10, 0x18
IRQ_STATUS, IRQ_ENABLE, CONTROL = 0x20, 0x28, 0x30
RD_WINDOW, WR_WINDOW, LOCK, RETIRED = 0x38, 0x40, 0x48, 0x50
CHAN_READ_ONLY = (STATUS, ERR_DETAIL, RETIRED)
CHAN_LAST = RETIRED

# Global page offsets
G_ID, G_PARAMS, G_SCRUB_CTRL, G_SCRUB_STATUS = 0x00, 0x08, 0x10, 0x18
G_SCRUB_ERR, G_ECC_CORR, G_ECC_UNCORR, G_ECC_LAST = 0x20, 0x28, 0x30, 0x38
G_FIX_STATUS, G_TMR_MISMATCH = 0x40, 0x48
G_FAULT_IRQ_STATUS, G_FAULT_IRQ_ENABLE, G_INIT_STATUS = 0x50, 0x58, 0x60
G_FIFO_CORR, G_GS_PARITY, G_DATA_ECC = 0x68, 0x70, 0x78
GLOBAL_READ_ONLY = (G_ID, G_PARAMS, G_SCRUB_STATUS, G_SCRUB_ERR, G_ECC_CORR,
                    G_ECC_UNCORR, G_ECC_LAST, G_FIX_STATUS, G_TMR_MISMATCH,
                    G_INIT_STATUS, G_FIFO_CORR, G_GS_PARITY, G_DATA_ECC)
GLOBAL_LAST = G_DATA_ECC
DATA_ECC_UNCORR_LSB = 32       # DATA_ECC: [31:0] corrected, [63:32] uncorrectable
# Global registers whose value depends on scrub timing or on injected upsets.
GLOBAL_FAULT_REGS = (G_SCRUB_ERR, G_ECC_CORR, G_ECC_UNCORR, G_ECC_LAST,
                     G_FIX_STATUS, G_TMR_MISMATCH, G_FAULT_IRQ_STATUS, G_FIFO_CORR)
COUNTER_MAX = 0xFFFF_FFFF
WRITTEN_MASK = 0x1FFF

CONTROL_RESUME, CONTROL_FLUSH, CONTROL_CLEAR_FLAGS = 1 << 0, 1 << 1, 1 << 2
ID_VALUE = (0x0001_0000 << 32) | 0x4956_4543
FULL_MASK = WORD_MASK


class ModelUndetermined(Exception):
    """The test asked for an answer the specification leaves to timing."""


def chan_addr(chan, offset):
    return CHAN_PAGE * chan + offset


def global_addr(offset):
    return GLOBAL_BASE + offset


def pool_addr(reg):
    return POOL_BASE + 8 * reg


@dataclass
class Retirement:
    """What the model predicts for one retired command."""
    chan: int
    cmd: int
    kind: str             # 'done' or 'error'
    err: int
    tag: int
    written: int
    writes: list


class _FifoEntry(list):
    """[cmd_word, ecc_err] of one queued command; corr_pending marks a planted
    correctable error not yet counted (the entry has not reached the head)."""

    def __init__(self, cmd_word, ecc_err=False):
        super().__init__([cmd_word, ecc_err])
        self.corr_pending = False


class _Channel:
    def __init__(self, nreg):
        self.cmd_lo = 0
        self.cmd_hi = 0
        self.fifo = deque()          # _FifoEntry [cmd_word, ecc_err]
        self.corr_moving = False     # a FIFO correction counted at a pop, not yet settled
        self.gs_parity_hit = None    # GsParityHit planted in the active gather/scatter
        self.acc_upset_bits = 0      # bits flipped in the active DOT's partial accumulator
        self.head_started = False
        self.halted = False
        self.tag = 0
        self.err_code = 0
        self.err_tag = 0
        self.err_written = 0
        self.flags = 0
        self.irq_status = 0
        self.irq_enable = IRQ_ERROR
        self.rd_window = (0, nreg - 1)
        self.wr_window = (0, nreg - 1)
        self.lock = False
        self.retired = 0

    def quiescent(self):
        """No command can start or retire without software acting."""
        return self.halted or not self.fifo


class Engine:
    """iron-vector as seen from the Wishbone bus.

    Bus operations are fed in acceptance order; the testbench reports two
    kinds of events in cycle order with them: started(chan) when it has seen
    a channel's head command active (optional; only used to decide pool window
    write errors), and retired(chan) when a command retired. The model applies
    a command's writes when it retires: active commands never conflict, so
    their results do not depend on slice timing, and two conflicting commands
    are never active together, so retirement order is their execution order.

    Answers the specification leaves to timing are not guessed: a read
    returns ('ack', None) when the value is not determined (expect_read gives
    the determined bits as a mask), and an access whose ACK/ERR depends on
    timing raises ModelUndetermined (a test that must arrange its traffic).
    """

    def __init__(self, channels=8, nreg=512, slice_steps=16, fifo_depth=4,
                 scrub_interval=64):
        # The parameter table of the specification: anything else stops elaboration.
        if not (1 <= channels <= 8 and nreg in (256, 512, 1024) and 1 <= slice_steps <= 64
                and fifo_depth in (2, 4, 8) and 16 <= scrub_interval <= 65535):
            raise ValueError(f"unsupported parameters: channels={channels} nreg={nreg} "
                             f"slice={slice_steps} fifo_depth={fifo_depth} "
                             f"scrub_interval={scrub_interval}")
        self.channels = channels
        self.nreg = nreg
        self.slice_steps = slice_steps
        self.fifo_depth = fifo_depth
        self.scrub_interval = scrub_interval
        self.reset()

    # -- state -----------------------------------------------------------------
    def reset(self):
        """Reset: every register to its reset value, the pool zeroized."""
        self.pool = [0] * self.nreg
        self.poisoned = set()
        self.chan = [_Channel(self.nreg) for _ in range(self.channels)]
        self.scrub_enable = 1
        self.fault_irq_enable = 0x1
        self.upsets_injected = False
        self.fifo_corr = 0
        # Counters of the protected data stores, moved only by the upsets a
        # test plants there (gs_parity_error, acc_upset); pool and TMR upsets
        # leave them alone.
        self.gs_parity = 0
        self.data_ecc_corr = 0
        self.data_ecc_uncorr = 0
        self.store_counts_known = True
        self.retirements = []

    def poison(self, reg):
        """The testbench made pool word `reg` uncorrectable (two bit flips)."""
        self.poisoned.add(reg)
        self.upsets_injected = True

    def note_upset(self):
        """The testbench flipped a correctable bit somewhere (fault counters move)."""
        self.upsets_injected = True

    def fifo_ecc_error(self, chan, index=0):
        """The testbench made FIFO entry `index` of `chan` uncorrectable."""
        self.chan[chan].fifo[index][1] = True

    def fifo_correctable(self, chan, index=0):
        """The testbench planted a correctable upset in FIFO entry `index` of `chan`.

        FIFO_CORR counts it when the entry reaches the head (at once for the
        head); an entry behind the head counts once however often this is
        called for it, and not at all if flushed first. Upsets planted in
        both halves of one entry together are one call.
        """
        entry = self.chan[chan].fifo[index]
        if index == 0:
            self._count_fifo_corr()
        else:
            entry.corr_pending = True

    def gs_parity_error(self, chan, kind, number):
        """The testbench flipped one bit of one gather/scatter queue entry of
        the channel's active command; the entry holds what GsParityHit(kind,
        number) names. Predicted when the command retires: the cut of an
        uncorrectable read of that word, code GS_PARITY, GS_PARITY + 1."""
        ch = self.chan[chan]
        if not ch.fifo or decode(ch.fifo[0][0]).opcode not in (OP_GATHER, OP_SCATTER):
            raise AssertionError(f"channel {chan} holds no gather or scatter for a parity error")
        if ch.gs_parity_hit is not None:
            raise AssertionError(f"channel {chan}: one parity error per command")
        ch.gs_parity_hit = GsParityHit(kind, number)

    def acc_upset(self, chan, bits):
        """The testbench flipped `bits` (1 or 2) bits of the channel's partial
        DOT accumulator between two of its slices. One: corrected on use, the
        result unchanged, DATA_ECC[31:0] + 1. Two: the DOT aborts before its
        write with ACC_ECC, nothing written, DATA_ECC[63:32] + 1."""
        ch = self.chan[chan]
        if bits not in (1, 2):
            raise ValueError(f"{bits} accumulator bits: one or two")
        if not ch.fifo or decode(ch.fifo[0][0]).opcode != OP_DOT:
            raise AssertionError(f"channel {chan} holds no DOT for an accumulator upset")
        if ch.acc_upset_bits:
            raise AssertionError(f"channel {chan}: one accumulator upset per command")
        ch.acc_upset_bits = bits

    def store_counts_settled(self):
        """GS_PARITY and DATA_ECC are determined: no planted upset waits for
        its command to retire, and none met an earlier abort."""
        return self.store_counts_known and not any(
            ch.gs_parity_hit is not None or ch.acc_upset_bits for ch in self.chan)

    def _count_store_upsets(self, outcome, parity, acc_bits):
        """Move GS_PARITY and DATA_ECC for the upsets planted in a retired command."""
        if parity is not None:
            if outcome.err == ERR_GS_PARITY:
                self.gs_parity = min(self.gs_parity + 1, COUNTER_MAX)
            elif outcome.aborted:
                # An earlier uncorrectable word stopped the command: whether the
                # entry was still checked is timing.
                self.store_counts_known = False
            else:
                raise AssertionError(f"parity hit {parity} names no entry of the command")
        if acc_bits == 1:
            if outcome.aborted:
                self.store_counts_known = False
            else:
                self.data_ecc_corr = min(self.data_ecc_corr + 1, COUNTER_MAX)
        elif acc_bits == 2:
            if outcome.err == ERR_ACC_ECC:
                self.data_ecc_uncorr = min(self.data_ecc_uncorr + 1, COUNTER_MAX)
            else:
                self.store_counts_known = False

    def _count_fifo_corr(self):
        self.fifo_corr = min(self.fifo_corr + 1, COUNTER_MAX)

    def _head_arrived(self, chan):
        """The channel's FIFO popped: a pending correction at the new head counts."""
        ch = self.chan[chan]
        if ch.fifo and ch.fifo[0].corr_pending:
            ch.fifo[0].corr_pending = False
            ch.corr_moving = True
            self._count_fifo_corr()

    def fifo_corr_settled(self):
        """FIFO_CORR is determined: no channel that can still move holds a
        pending correction or has just counted one at a pop."""
        for ch in self.chan:
            pending = any(entry.corr_pending for entry in ch.fifo)
            if ch.quiescent():
                ch.corr_moving = False
            elif pending or ch.corr_moving:
                return False
        return True

    def gs_cycle_bound(self, cmd):
        """Cycle bound of a gather or scatter alone, on the current pool."""
        return gs_cycle_bound(cmd, self.pool, self.scrub_interval)

    def _write_pool(self, reg, word):
        self.pool[reg] = word & WORD_MASK
        self.poisoned.discard(reg)

    def windows(self, chan):
        ch = self.chan[chan]
        return {"rd": ch.rd_window, "wr": ch.wr_window}

    def verdict(self, chan):
        """Start-check verdict of the channel's head command, ignoring hazards."""
        ch = self.chan[chan]
        cmd, ecc_err = ch.fifo[0]
        return check(cmd, chan, self.windows(chan), {}, self.nreg, ecc_err)

    def pending_ranges(self):
        """Every not-yet-retired command (chan, ranges, known_active)."""
        out = []
        for number, ch in enumerate(self.chan):
            for position, (cmd, ecc_err) in enumerate(ch.fifo):
                if ecc_err or is_illegal(cmd):
                    continue
                known_active = position == 0 and ch.head_started
                out.append((number, ranges(cmd, self.nreg), known_active))
        return out

    # -- events ----------------------------------------------------------------
    def started(self, chan):
        ch = self.chan[chan]
        if not ch.fifo or ch.halted:
            raise AssertionError(f"channel {chan} reported started with nothing to start")
        ch.head_started = True

    def retired(self, chan):
        """Apply the channel's head command; returns the predicted Retirement."""
        ch = self.chan[chan]
        if not ch.fifo:
            raise AssertionError(f"channel {chan} retired a command it does not hold")
        if ch.halted:
            raise AssertionError(f"channel {chan} retired a command while halted")
        cmd, _ = ch.fifo[0]
        verdict, err = self.verdict(chan)
        fields = decode(cmd)
        parity, acc_bits = ch.gs_parity_hit, ch.acc_upset_bits
        ch.gs_parity_hit, ch.acc_upset_bits = None, 0
        ch.fifo.popleft()
        self._head_arrived(chan)
        ch.head_started = False
        ch.retired = min(ch.retired + 1, 0xFFFF_FFFF)
        ch.tag = fields.tag
        if verdict == "reject":
            if parity is not None or acc_bits:
                raise AssertionError(f"channel {chan}: upset planted in a rejected command")
            result = Retirement(chan, cmd, "error", err, fields.tag, 0, [])
        else:
            outcome = run_command(fields, self.pool, frozenset(self.poisoned), parity, acc_bits)
            self._count_store_upsets(outcome, parity, acc_bits)
            for addr, word in outcome.writes:
                self._write_pool(addr, word)
            # Only a flag that goes from clear to set raises IRQ_STATUS.FLAG.
            if outcome.flags & ~ch.flags:
                ch.irq_status |= IRQ_FLAG
            ch.flags |= outcome.flags
            if outcome.aborted:
                result = Retirement(chan, cmd, "error", outcome.err, fields.tag,
                                    outcome.written, outcome.writes)
            else:
                result = Retirement(chan, cmd, "done", ERR_NONE, fields.tag,
                                    outcome.written, outcome.writes)
        if result.kind == "error":
            ch.err_code = result.err
            ch.err_tag = result.tag
            ch.err_written = result.written & WRITTEN_MASK
            ch.irq_status |= IRQ_ERROR
            ch.halted = True
        else:
            ch.irq_status |= IRQ_DONE
        self.retirements.append(result)
        return result

    # -- bus -------------------------------------------------------------------
    def _decode_addr(self, addr):
        """('chan', c, off) | ('global', off) | ('pool', reg) | None if unmapped."""
        if addr & 0x7 or addr >> 16:
            return None
        if addr >= POOL_BASE:
            reg = (addr - POOL_BASE) >> 3
            return ("pool", reg) if reg < self.nreg else None
        if addr >= GLOBAL_BASE:
            offset = addr - GLOBAL_BASE
            return ("global", offset) if offset <= GLOBAL_LAST else None
        chan, offset = addr // CHAN_PAGE, addr % CHAN_PAGE
        if chan >= self.channels or offset > CHAN_LAST:
            return None
        return ("chan", chan, offset)

    def write(self, addr, data, sel=0xFF):
        """A write accepted on the bus: ('ack', None) or ('err', None)."""
        target = self._decode_addr(addr)
        if sel != 0xFF or target is None:
            return ("err", None)
        data &= WORD_MASK
        if target[0] == "pool":
            return self._pool_write(target[1], data)
        if target[0] == "global":
            return self._global_write(target[1], data)
        return self._chan_write(target[1], target[2], data)

    def _pool_write(self, reg, data):
        hit_active = hit_pending = False
        for _, rng, known_active in self.pending_ranges():
            if any(overlaps(r, (reg, reg)) for r in rng.values()):
                if known_active:
                    hit_active = True
                else:
                    hit_pending = True
        if hit_active:
            return ("err", None)
        if hit_pending:
            raise ModelUndetermined(
                f"pool window write to {reg} hits a command that may or may not be active")
        self._write_pool(reg, data)
        return ("ack", None)

    def _global_write(self, offset, data):
        if offset in GLOBAL_READ_ONLY:
            return ("err", None)
        if offset == G_SCRUB_CTRL:
            self.scrub_enable = data & 1
        elif offset == G_FAULT_IRQ_ENABLE:
            self.fault_irq_enable = data & 0x7
        return ("ack", None)

    def _chan_write(self, chan, offset, data):
        ch = self.chan[chan]
        if offset in CHAN_READ_ONLY:
            return ("err", None)
        if offset == CMD_LO:
            ch.cmd_lo = data
        elif offset == CMD_HI:
            if len(ch.fifo) >= self.fifo_depth:
                return ("err", None)
            ch.cmd_hi = data
            ch.fifo.append(_FifoEntry((data << 64) | ch.cmd_lo))
        elif offset == IRQ_STATUS:
            ch.irq_status &= ~data & 0x7
        elif offset == IRQ_ENABLE:
            ch.irq_enable = data & 0x7
        elif offset == CONTROL:
            self._control(chan, data & 0x7)
        elif offset in (RD_WINDOW, WR_WINDOW):
            if ch.lock:
                return ("err", None)
            if ch.fifo:
                raise ModelUndetermined(
                    f"window of channel {chan} written with commands queued")
            window = (data & 0x1FFF, (data >> 32) & 0x1FFF)
            if offset == RD_WINDOW:
                ch.rd_window = window
            else:
                ch.wr_window = window
        elif offset == LOCK:
            if data & 1:
                ch.lock = True
        return ("ack", None)

    def _control(self, chan, bits):
        ch = self.chan[chan]
        if bits & CONTROL_CLEAR_FLAGS:
            ch.flags = 0
        action = bits & (CONTROL_RESUME | CONTROL_FLUSH)
        if action == 0:
            return
        if action == (CONTROL_RESUME | CONTROL_FLUSH):
            raise ModelUndetermined("RESUME and FLUSH written together")
        if not ch.halted:
            if action == CONTROL_FLUSH and ch.fifo:
                raise ModelUndetermined(f"FLUSH of channel {chan} while it runs")
            return
        ch.halted = False
        if action == CONTROL_FLUSH:
            ch.fifo.clear()

    def read(self, addr, sel=0xFF):
        """('ack', value) or ('err', None); value None when not determined."""
        kind, value, mask = self.expect_read(addr, sel)
        if kind == "err":
            return ("err", None)
        return ("ack", value if mask == FULL_MASK else None)

    def expect_read(self, addr, sel=0xFF):
        """(kind, value, mask): mask has a 1 for every bit the model determines."""
        target = self._decode_addr(addr)
        if sel != 0xFF or target is None:
            return ("err", None, 0)
        if target[0] == "pool":
            return self._pool_read(target[1])
        if target[0] == "global":
            return self._global_read(target[1])
        return self._chan_read(target[1], target[2])

    def _pool_read(self, reg):
        for _, rng, _ in self.pending_ranges():
            if overlaps(rng["vd"], (reg, reg)):
                return ("ack", 0, 0)  # a command may be writing it right now
        if reg in self.poisoned:
            return ("err", None, 0)
        return ("ack", self.pool[reg], FULL_MASK)

    def params_word(self):
        return (self.channels | (self.nreg << 8) | (VLEN << 24)
                | (self.slice_steps << 32) | (self.fifo_depth << 40)
                | (self.scrub_interval << 48))

    def _global_read(self, offset):
        if offset == G_ID:
            return ("ack", ID_VALUE, FULL_MASK)
        if offset == G_PARAMS:
            return ("ack", self.params_word(), FULL_MASK)
        if offset == G_SCRUB_CTRL:
            return ("ack", self.scrub_enable, FULL_MASK)
        if offset == G_FAULT_IRQ_ENABLE:
            return ("ack", self.fault_irq_enable, FULL_MASK)
        if offset == G_INIT_STATUS:
            return ("ack", 1, FULL_MASK)
        if offset == G_SCRUB_STATUS:
            return ("ack", 0, 0)
        if offset == G_FIFO_CORR:
            # Pool upsets do not move it; only planted FIFO upsets do.
            return ("ack", self.fifo_corr, FULL_MASK if self.fifo_corr_settled() else 0)
        if offset in (G_GS_PARITY, G_DATA_ECC):
            value = (self.gs_parity if offset == G_GS_PARITY else
                     self.data_ecc_corr | self.data_ecc_uncorr << DATA_ECC_UNCORR_LSB)
            return ("ack", value, FULL_MASK if self.store_counts_settled() else 0)
        if offset in GLOBAL_FAULT_REGS:
            # Without injected upsets nothing is ever corrected, detected or
            # dropped; with them the counts depend on which reader came first.
            return ("ack", 0, 0 if self.upsets_injected else FULL_MASK)
        return ("err", None, 0)

    def _chan_read(self, chan, offset):
        ch = self.chan[chan]
        settled = ch.quiescent()
        if offset == CMD_LO:
            return ("ack", ch.cmd_lo, FULL_MASK)
        if offset == CMD_HI:
            return ("ack", ch.cmd_hi, FULL_MASK)
        if offset == STATUS:
            if not settled:
                return ("ack", 0, 0)
            level = len(ch.fifo)
            state = CH_HALTED if ch.halted else CH_IDLE
            value = (state | (ch.err_code << 4) | (ch.flags << 8) | (level << 12)
                     | (int(level >= self.fifo_depth) << 16) | (ch.tag << 24))
            # PROGRESS and WRITTEN describe the active command; with none
            # active the specification does not say what they hold.
            mask = FULL_MASK & ~((0x1FFF << 32) | (0x1FFF << 48))
            return ("ack", value, mask)
        if offset == ERR_DETAIL:
            if not settled:
                return ("ack", 0, 0)
            value = ch.err_code | (ch.err_tag << 8) | (ch.err_written << 16)
            return ("ack", value, FULL_MASK)
        if offset == IRQ_STATUS:
            return ("ack", ch.irq_status, FULL_MASK if settled else 0)
        if offset == IRQ_ENABLE:
            return ("ack", ch.irq_enable, FULL_MASK)
        if offset == CONTROL:
            return ("ack", 0, FULL_MASK)
        if offset == RD_WINDOW:
            return ("ack", ch.rd_window[0] | (ch.rd_window[1] << 32), FULL_MASK)
        if offset == WR_WINDOW:
            return ("ack", ch.wr_window[0] | (ch.wr_window[1] << 32), FULL_MASK)
        if offset == LOCK:
            return ("ack", int(ch.lock), FULL_MASK)
        if offset == RETIRED:
            return ("ack", ch.retired, FULL_MASK if settled else 0)
        return ("err", None, 0)

    def irq_expected(self, chan):
        ch = self.chan[chan]
        return bool(ch.irq_status & ch.irq_enable)

    def all_quiescent(self):
        return all(ch.quiescent() for ch in self.chan)
