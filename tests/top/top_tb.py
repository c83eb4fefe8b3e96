"""Top-level tests of iron_vector: kernels, random streams with upsets, bad
input, corner cases and the latency, slice-wait and scrub targets."""
import os

import cocotb
from pathlib import Path
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.wishbone.driver import WBOp, WishboneMaster

from fault_inject import FifoPayload
from model import iv_model as ivm
from tb_env import CLOCK_PS, SETTLE, TopEnv, SRC_SCRUB_BIT, GRANT_ADDR_LSB, GRANT_ADDR_W

NREG = 512
SEED = int(os.environ.get("TOP_SEED", "1"))


def command(op, vd=0, vs1=0, vs2=0, count=0, ew16=0, sf=0, scalar=0, tag=0, **extra):
    return ivm.encode(opcode=op, vd_head=vd, vs1_head=vs1, vs2_head=vs2, count=count, ew16=ew16,
                    sf=sf, scalar=scalar & 0xFFFF_FFFF, tag=tag & 0xFF, **extra)


async def new_env(dut, seed=SEED):
    env = TopEnv(dut, seed=seed)
    await env.start()
    return env


def random_elements(rng, count, bits):
    low, high = -(1 << (bits - 1)), 1 << (bits - 1)
    values = rng.integers(low, high, count)
    values[:4] = [low, high - 1, -1, 0]
    return values


async def load_vector(env, head, values, bits):
    words = ivm.pack_elements([int(v) for v in values], bits)
    await env.load_pool({head + index: word for index, word in enumerate(words)})


def backdoor_elements(env, head, count, bits):
    regs = -(-count // (64 // bits))
    words = [env.backdoor_word(head + i)[0] for i in range(regs)]
    return np.array(ivm.unpack_elements(words, bits, count), dtype=np.int64)


@cocotb.test()
async def test_smoke(dut):
    """Reset, identification, one command of each kind."""
    env = await new_env(dut)

    async def body():
        await env.load_pool({reg: (reg * 0x0807_0605_0403_0201) & ivm.WORD_MASK for reg in range(64)})
        for chan, cmd in enumerate([
                command(ivm.OP_ADD, vd=100, vs1=0, vs2=8, count=8 * 8, tag=1),
                command(ivm.OP_SUB, ew16=1, vd=110, vs1=0, vs2=8, count=4 * 8 - 1, tag=2),
                command(ivm.OP_MUL, sf=1, vd=120, vs1=16, count=8 * 4, scalar=-3, tag=3),
                command(ivm.OP_AXPY, ew16=1, vd=130, vs1=20, vs2=30, count=4 * 6, scalar=-2, tag=4),
                command(ivm.OP_DOT, vd=140, vs1=0, vs2=32, count=8 * 16, tag=5),
                command(ivm.OP_DOT, ew16=1, sf=1, vd=141, vs1=0, count=4 * 16 - 2, scalar=1, tag=6),
                command(ivm.OP_ADD, vd=40, vs1=40, vs2=40, count=8 * 4 - 5, tag=7),
                command(ivm.OP_ADD, count=0, tag=8)]):
            env.push_ops(chan, cmd)
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 20_000)
    env.finish()


@cocotb.test()
async def test_cocotbext_wishbone_master(dut):
    """cocotbext-wishbone's WishboneMaster drives registers, the pool window,
    an ERR case and a command push; every answer against the model."""
    env = TopEnv(dut, drive_bus=False)
    await env.start()
    wbm = WishboneMaster(dut, None, dut.clk_i, width=64, timeout=200, signals_dict={
        "cyc": "wb_cyc_i", "stb": "wb_stb_i", "we": "wb_we_i", "adr": "wb_adr_i",
        "datwr": "wb_dat_i", "datrd": "wb_dat_o", "ack": "wb_ack_o", "sel": "wb_sel_i",
        "err": "wb_err_o", "stall": "wb_stall_o"})
    add = command(ivm.OP_ADD, ew16=1, vd=20, vs1=4, vs2=8, count=4 * 4, tag=0x5C)
    ops = [(0x0800, None, 0xFF), (0x0808, None, 0xFF), (ivm.pool_addr(4), 0x7FFF_0001_8000_FFFF, 0xFF),
           (ivm.pool_addr(8), 0x0001_0001_FFFF_0001, 0xFF), (ivm.pool_addr(4), None, 0xFF),
           (ivm.chan_addr(3, ivm.IRQ_ENABLE), 0x3, 0xFF), (ivm.chan_addr(3, ivm.STATUS), None, 0x0F),
           (ivm.chan_addr(3, ivm.STATUS), 0, 0xFF), (ivm.chan_addr(3, ivm.CMD_LO), add & ivm.WORD_MASK, 0xFF),
           (ivm.chan_addr(3, ivm.CMD_HI), add >> 64, 0xFF)]

    async def body():
        # One request per cycle of the master, the model told first so that a
        # push is in the model before the command can start.
        for adr, dat, sel in ops:
            if dat is None:
                kind, value, mask = env.model.expect_read(adr, sel)
            else:
                kind, value, mask = env.model.write(adr, dat, sel) + (0,)
            res = (await wbm.send_cycle([WBOp(adr, dat=dat, sel=sel)]))[0]
            got = {1: "ack", 2: "err"}.get(res.ack, f"code {res.ack}")
            assert got == kind, f"0x{adr:04x}: {got}, model {kind}"
            if dat is None and kind == "ack":
                assert (int(res.datrd) ^ value) & mask == 0, f"0x{adr:04x}: 0x{int(res.datrd):x}"
        await env.wait_until(lambda: env.model.chan[3].retired == 1, 500, "the ADD to retire")
        await env.cycles(SETTLE + 2)
        assert int(dut.irq_o.value) >> 3 & 1, "DONE IRQ not raised"
        results = await wbm.send_cycle([WBOp(ivm.pool_addr(20 + i), sel=0xFF) for i in range(4)] +
                                       [WBOp(ivm.chan_addr(3, ivm.RETIRED), sel=0xFF)])
        expect = env.model.pool[20:24] + [1]
        assert [int(r.datrd) for r in results] == expect, [hex(int(r.datrd)) for r in results]
        env.check_pool_backdoor()

    await env.guarded(body(), 5_000)
    env.finish()


# ---------------------------------------------------------------------------
# (a) The Zoozve 512-element dotproduct and axpy kernels on all channels
# ---------------------------------------------------------------------------
async def kernels(dut, ew16, env=None):
    """Both kernels on every channel of the configuration the env was built for."""
    if env is None:
        env = await new_env(dut)
    channels, nreg = env.channels, env.nreg
    bits = 16 if ew16 else 8
    dtype = np.int16 if ew16 else np.int8
    count = 512
    regs = count * bits // 64
    rng = np.random.default_rng(100 + ew16)
    x_vec = random_elements(rng, count, bits).astype(dtype)
    y_vec = random_elements(rng, count, bits).astype(dtype)
    x_head, y_head = 0, regs
    await load_vector(env, x_head, x_vec, bits)
    await load_vector(env, y_head, y_vec, bits)
    numpy_checked = []
    first_retirement = len(env.retire_log)

    # DOT on every channel at once: shared sources, one register each.
    dot_dest = [2 * regs + chan for chan in range(channels)]
    for chan in range(channels):
        await env.set_windows(chan, (0, 2 * regs - 1), (dot_dest[chan], dot_dest[chan]))
    expected_dot = int(np.dot(x_vec.astype(np.int64), y_vec.astype(np.int64)))

    def dot_hook(cycle, chan, result):
        got = env.backdoor_word(dot_dest[chan])[0]
        if got != expected_dot & ivm.WORD_MASK:
            env.fail(f"dot channel {chan}: 0x{got:016x}, NumPy {expected_dot}")
        numpy_checked.append(("dot", chan))

    env.retire_hooks.append(dot_hook)
    for chan in range(channels):
        env.push_ops(chan, command(ivm.OP_DOT, vd=dot_dest[chan], vs1=x_head, vs2=y_head,
                                   count=count, ew16=ew16, tag=0x10 + chan))
    await env.guarded(env.check_everything(), 40_000)
    env.retire_hooks.clear()

    # AXPY on every channel at once. A channel's destination is its own
    # write window; the pool holds only (NREG - 2 source groups) / regs
    # destinations beside the two sources, so channels beyond that share a
    # destination slot with an earlier one and wait on the hazard until it
    # retires.
    slots = (nreg - 2 * regs) // regs
    dest = [2 * regs + (chan % slots) * regs for chan in range(channels)]
    scalars = [-1, 3, 127 if not ew16 else 32767, -128 if not ew16 else -32768, 0, 1, -7, 55]
    for chan in range(channels):
        await env.set_windows(chan, (0, 2 * regs - 1), (dest[chan], dest[chan] + regs - 1))

    def axpy_hook(cycle, chan, result):
        got = backdoor_elements(env, dest[chan], count, bits)
        with np.errstate(over="ignore"):
            ref = (dtype(scalars[chan % 8]) * x_vec + y_vec).astype(dtype).astype(np.int64)
        if not np.array_equal(got, ref):
            env.fail(f"axpy channel {chan}: differs from NumPy at "
                     f"{int(np.flatnonzero(got != ref)[0])}")
        numpy_checked.append(("axpy", chan))

    env.retire_hooks.append(axpy_hook)
    for chan in range(channels):
        env.push_ops(chan, command(ivm.OP_AXPY, vd=dest[chan], vs1=x_head, vs2=y_head, count=count,
                                   ew16=ew16, scalar=scalars[chan % 8], tag=0x20 + chan))
    await env.guarded(env.check_everything(bus_pool=True), 80_000)
    env.retire_hooks.clear()
    assert len(numpy_checked) == 2 * channels, numpy_checked
    order = [chan for _, chan, _, _ in env.retire_log[first_retirement + channels:]]
    dut._log.info(f"int{bits}: dot and axpy on {channels} channels match model and NumPy; axpy "
                  f"retire order {order}")
    # Leave the windows as reset made them, for whatever runs next.
    for chan in range(channels):
        await env.set_windows(chan, (0, nreg - 1), (0, nreg - 1))
    env.finish()
    return env


@cocotb.test()
async def test_kernels_int8(dut):
    await kernels(dut, 0)


@cocotb.test()
async def test_kernels_int16(dut):
    await kernels(dut, 1)


# ---------------------------------------------------------------------------
# (b) Random command streams with window traffic and single-bit upsets
# ---------------------------------------------------------------------------
class Layout:
    """Where the random streams keep their operands, scaled to the pool and
    channel count. At the default parameters: shared read-only sources 0..127
    (64..95 index words below 64, 96..127 index words mostly below 512),
    private destinations of 40 registers a channel from 128, scratch 448..511
    for window traffic and occasional sources."""

    def __init__(self, nreg=NREG, channels=8):
        self.nreg = nreg
        self.channels = channels
        quarter = nreg // 4
        self.shared = (0, quarter - 1)
        self.data = (0, quarter // 2 - 1)
        self.index_small = (quarter // 2, quarter * 3 // 4 - 1)
        self.index_wide = (quarter * 3 // 4, quarter - 1)
        self.scratch = (nreg - nreg // 8, nreg - 1)
        self.private_base = quarter
        self.private_size = (self.scratch[0] - quarter) // channels
        if self.private_size < 17:
            raise AssertionError(f"layout: {self.private_size} private registers a channel")

    def private(self, chan):
        base = self.private_base + self.private_size * chan
        return base, base + self.private_size - 1

    def index_words(self, nprng):
        """{reg: word} for both index regions."""
        words = {}
        for (lo, hi), limit in ((self.index_small, 64), (self.index_wide, 512)):
            for reg in range(lo, hi + 1):
                lanes = nprng.integers(0, limit, 4)
                wide = nprng.random(4) < 0.03     # an occasional index far out of range
                lanes = np.where(wide, nprng.integers(0, 1 << 16, 4), lanes)
                words[reg] = ivm.pack_elements([int(v) for v in lanes], 16)[0]
        return words


DEFAULT_LAYOUT = Layout()
SHARED = DEFAULT_LAYOUT.shared             # read-only sources for everyone
PRIVATE_BASE, PRIVATE_SIZE = DEFAULT_LAYOUT.private_base, DEFAULT_LAYOUT.private_size
SCRATCH = DEFAULT_LAYOUT.scratch           # window traffic and occasional sources


def private(chan, layout=DEFAULT_LAYOUT):
    return layout.private(chan)


def random_command(rng, chan, tag, layout=DEFAULT_LAYOUT):
    """A legal command of any opcode; destinations in the channel's own region,
    sources anywhere (another channel's region makes a real inter-channel
    hazard)."""
    ops = [ivm.OP_ADD, ivm.OP_SUB, ivm.OP_MUL, ivm.OP_AXPY, ivm.OP_DOT, ivm.OP_GATHER,
           ivm.OP_SCATTER]
    op = rng.choice(ops)
    if op in (ivm.OP_GATHER, ivm.OP_SCATTER):
        return random_gather_scatter(rng, chan, tag, layout, op)
    ew16 = rng.randrange(2)
    lanes = 4 if ew16 else 8
    sf = int(op in (ivm.OP_ADD, ivm.OP_SUB, ivm.OP_MUL, ivm.OP_DOT) and rng.random() < 0.3)
    scalar = rng.getrandbits(32)
    lo, hi = layout.private(chan)
    if op == ivm.OP_DOT:
        nregs = rng.randint(1, 24)
        count = rng.randint((nregs - 1) * lanes + 1, nregs * lanes)
        vd = rng.randint(lo, hi)

        def source():
            region = rng.choice(["shared", "shared", "own", "scratch", "other"])
            if region == "own":
                return rng.randint(lo, hi - nregs + 1)
            return _source_in(rng, region, chan, nregs, layout)
        vs1, vs2 = source(), source()
        if rng.random() < 0.2:
            vs2 = vs1
    else:
        nregs = rng.randint(1, 16)
        count = rng.randint((nregs - 1) * lanes + 1, nregs * lanes)
        vd = rng.randint(lo, hi - nregs + 1)

        def source():
            region = rng.choice(["shared", "shared", "inplace", "own", "scratch", "other"])
            if region == "inplace":
                return vd
            if region == "own":
                # Disjoint from vd inside the own region, when there is room.
                room = [h for h in range(lo, hi - nregs + 2) if h + nregs <= vd or h > vd + nregs - 1]
                if room:
                    return rng.choice(room)
                return vd
            return _source_in(rng, region, chan, nregs, layout)
        vs1, vs2 = source(), source()
        if rng.random() < 0.15:
            vs2 = vs1
    if rng.random() < 0.03:
        count = 0
    return command(op, vd=vd, vs1=vs1, vs2=vs2, count=count, ew16=ew16, sf=sf, scalar=scalar,
                   tag=tag)


def random_gather_scatter(rng, chan, tag, layout, op):
    """A gather or scatter: the data group in the channel's own region (gather
    destination, scatter destination of s elements), the data source outside
    it, the indices from one of the two index regions. The source or
    destination length s is drawn so that in-range, out-of-range and
    duplicate indices all occur; now and then s = 0, or s so large that the
    group leaves the pool (RANGE)."""
    ew16 = rng.randrange(2)
    lanes = 4 if ew16 else 8
    lo, hi = layout.private(chan)
    count = rng.randint(1, 16 * lanes)
    region = layout.index_small if rng.random() < 0.5 else layout.index_wide
    index_regs = -(-count // 4)
    vs2 = rng.randint(region[0], max(region[0], region[1] - index_regs + 1))
    source_region = rng.choice(["data", "data", "scratch", "other"])
    if source_region == "data":
        src_lo, src_hi = layout.data
    elif source_region == "scratch":
        src_lo, src_hi = layout.scratch
    else:
        others = [c for c in range(layout.channels) if c != chan] or [chan]
        src_lo, src_hi = layout.private(rng.choice(others))
        if src_lo == lo:
            src_lo, src_hi = layout.data
    draw = rng.random()
    if op == ivm.OP_GATHER:
        vd = rng.randint(lo, hi - (-(-count // lanes)) + 1)
        room = (src_hi - src_lo + 1) * lanes
        if draw < 0.03:
            length = 0
        elif draw < 0.05:
            length = rng.choice([0xFFFF_FFFF, (layout.nreg + 1) * lanes])
        elif draw < 0.5:
            length = rng.randint(1, min(64, room))
        else:
            length = rng.randint(1, min(512, room))
        length_regs = -(-length // lanes) if length <= room else 1
        vs1 = rng.randint(src_lo, src_hi - length_regs + 1)
    else:
        source_regs = -(-count // lanes)
        vs1 = rng.randint(src_lo, src_hi - source_regs + 1)
        dest_regs = rng.randint(1, 16)
        if draw < 0.03:
            length = 0
        elif draw < 0.05:
            length = 0xFFFF_FFFF
        else:
            length = rng.randint((dest_regs - 1) * lanes + 1, dest_regs * lanes)
        vd = rng.randint(lo, hi - dest_regs + 1)
    return command(op, vd=vd, vs1=vs1, vs2=vs2, count=count, ew16=ew16, scalar=length, tag=tag)


def _source_in(rng, region, chan, nregs, layout=DEFAULT_LAYOUT):
    if region == "scratch":
        return rng.randint(layout.scratch[0], layout.scratch[1] - nregs + 1)
    if region == "other":
        others = [c for c in range(layout.channels) if c != chan] or [chan]
        lo, hi = layout.private(rng.choice(others))
        return rng.randint(lo, hi - nregs + 1)
    return rng.randint(layout.shared[0], layout.shared[1] - nregs + 1)


def free_register(env, rng, regions):
    """A register no queued or active command uses (a window write there is
    decided: ACK)."""
    pending = env.model.pending_ranges()
    recent = [rng_dict for _, rng_dict in env.recent_retired]
    for _ in range(20):
        lo, hi = rng.choice(regions)
        reg = rng.randint(lo, hi)
        if any(ivm.overlaps(r, (reg, reg)) for _, rd, _ in pending for r in rd.values()):
            continue
        if any(ivm.overlaps(r, (reg, reg)) for rd in recent for r in rd.values()):
            continue
        return reg
    return None


def scatter_detail(env, fields, addr, got):
    """For a scatter result that differs: the elements that hit the register
    (element: lane <- source value), from the sources, which the command
    does not write."""
    if fields.opcode != ivm.OP_SCATTER:
        return ""
    pool, lanes, bits = env.model.pool, fields.lanes, fields.ew
    hits = []
    for element in range(fields.count):
        index = ivm.get_element(pool, fields.vs2_head, element, ivm.INDEX_BITS)
        if index < fields.scalar and fields.vd_head + index // lanes == addr:
            value = ivm.get_element(pool, fields.vs1_head, element, bits)
            hits.append(f"{element}: lane {index % lanes} <- 0x{value:x}")
    design = [f"0x{v:x}" for v in ivm.unpack_elements([got], bits, signed=False)]
    return f" (elements hitting it: {', '.join(hits)}; design lanes {design})"


async def random_stream(dut, seed, commands_per_channel, upset_period, env=None):
    """Random commands on every channel (gather and scatter among them),
    window traffic and single-bit upsets; every result and register against
    the model."""
    if env is None:
        env = await new_env(dut, seed)
    nreg, channels = env.nreg, env.channels
    layout = Layout(nreg, channels)
    rng = env.rng
    nprng = np.random.default_rng(seed)
    initial = {reg: int(word) for reg, word in enumerate(
        nprng.integers(0, 1 << 63, nreg, dtype=np.uint64) * 2 + nprng.integers(0, 2, nreg))}
    initial.update(layout.index_words(nprng))
    await env.load_pool(initial)
    state = {"running": True, "flips": 0, "window_ops": 0, "resumes": 0, "housekeeping": 0}
    rd_base_max, rd_limit_min = nreg // 8, nreg * 25 // 32

    async def channel_driver(chan):
        tag = 0
        for _ in range(commands_per_channel):
            ch = env.model.chan[chan]
            await env.wait_until(lambda: len(ch.fifo) <= env.fifo_depth - 2 or ch.halted,
                                 200_000, f"FIFO space on channel {chan}")
            settled = env.cycle - env.last_event[chan] > SETTLE
            if ch.halted:
                await env.wait_until(lambda: env.cycle - env.last_event[chan] > SETTLE, 100,
                                     "settle")
                await env.write(ivm.chan_addr(chan, ivm.CONTROL),
                                ivm.CONTROL_FLUSH if rng.random() < 0.3 else ivm.CONTROL_RESUME)
                state["resumes"] += 1
                continue
            if rng.random() < 0.06:
                await env.wait_until(lambda: ch.quiescent(), 200_000, f"channel {chan} to drain")
                await env.wait_until(lambda: env.cycle - env.last_event[chan] > SETTLE, 100,
                                     "settle")
                settled = True
            if not ch.fifo and not ch.halted and settled and rng.random() < 0.5:
                # Software housekeeping on an idle channel: clear or re-enable
                # interrupts, clear the sticky flags, narrow or widen the
                # windows (a command outside them is then rejected).
                await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), rng.randrange(8))
                await env.write(ivm.chan_addr(chan, ivm.IRQ_ENABLE), rng.randrange(8))
                if rng.random() < 0.3:
                    await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_CLEAR_FLAGS)
                if rng.random() < 0.5:
                    lo, hi = layout.private(chan)
                    await env.set_windows(chan, (rng.randint(0, rd_base_max),
                                                 rng.randint(rd_limit_min, nreg - 1)),
                                          (lo + rng.randint(0, 4), hi - rng.randint(0, 4)))
                else:
                    await env.set_windows(chan, (0, nreg - 1), (0, nreg - 1))
                state["housekeeping"] += 1
            tag = (tag + 1) & 0xFF
            if rng.random() < 0.04:
                # An occasional bad command: rejected, the channel halts.
                cmd = command(ivm.OP_ADD, vd=layout.private(chan)[0], vs1=0, vs2=0, count=8,
                              tag=tag, rsvd_lo=1)
            else:
                cmd = random_command(rng, chan, tag, layout)
            if ivm.decode(cmd).opcode in (ivm.OP_GATHER, ivm.OP_SCATTER):
                env.stats["gather/scatter pushed"] += 1
            await env.push(chan, cmd)
            await env.cycles(rng.randint(0, 60))
        # Leave the channel runnable at the end.
        ch = env.model.chan[chan]
        await env.wait_until(lambda: ch.quiescent(), 400_000, f"channel {chan} to drain")
        if ch.halted:
            await env.wait_until(lambda: env.cycle - env.last_event[chan] > SETTLE, 100, "settle")
            await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_FLUSH)

    async def window_traffic():
        while state["running"]:
            await env.cycles(rng.randint(5, 80))
            if env.queue:
                continue
            choice = rng.random()
            if choice < 0.4:
                # Index regions stay as loaded, so that indices stay mostly in range.
                reg = free_register(env, rng, [layout.scratch, layout.scratch, layout.data] +
                                    [layout.private(c) for c in range(channels)])
                if reg is not None:
                    env.submit(True, ivm.pool_addr(reg), rng.getrandbits(64))
                    state["window_ops"] += 1
            elif choice < 0.8:
                env.submit(False, ivm.pool_addr(rng.randrange(nreg)))
                state["window_ops"] += 1
            else:
                # Status of a random channel: scoreboarded when it is settled.
                chan = rng.randrange(channels)
                for offset in (ivm.STATUS, ivm.ERR_DETAIL, ivm.IRQ_STATUS, ivm.RETIRED):
                    env.submit(False, ivm.chan_addr(chan, offset))

    async def upsets():
        while state["running"]:
            await env.cycles(rng.randint(upset_period // 2, upset_period * 3 // 2))
            if env.flip_single() is not None:
                state["flips"] += 1

    def result_hook(cycle, chan, result):
        # Every word a command wrote, in the pool at its retirement (nothing
        # else can write it in that cycle), so a wrong result names its command.
        # A scatter may write a word more than once: the last write counts.
        for addr, word in dict(result.writes).items():
            got = env.backdoor_word(addr)[0]
            if got != word:
                fields = ivm.decode(result.cmd)
                env.fail(f"channel {chan} {ivm.OP_NAMES.get(fields.opcode)} tag "
                         f"0x{result.tag:02x} ({fields}): register {addr} holds 0x{got:016x}, "
                         f"model 0x{word:016x}{scatter_detail(env, fields, addr, got)}; "
                         f"{env.describe_state()}")
                break
        env.stats["results checked at retirement"] += 1

    async def body():
        env.retire_hooks.append(result_hook)
        side = [cocotb.start_soon(window_traffic()), cocotb.start_soon(upsets())]
        drivers = [cocotb.start_soon(channel_driver(chan)) for chan in range(channels)]
        for task in drivers:
            await task
        state["running"] = False
        for task in side:
            await task
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 400_000)
    # Faults: only single upsets were injected, so nothing is uncorrectable.
    uncorr = await env.read(ivm.global_addr(ivm.G_ECC_UNCORR), check=False)
    corr = await env.read(ivm.global_addr(ivm.G_ECC_CORR), check=False)
    fault = await env.read(ivm.global_addr(ivm.G_FAULT_IRQ_STATUS), check=False)
    tmr = await env.read(ivm.global_addr(ivm.G_TMR_MISMATCH), check=False)
    assert uncorr.data == 0, f"ECC_UNCORR {uncorr.data} with single upsets only"
    assert fault.data & 0x3 == 0, f"FAULT_IRQ_STATUS 0x{fault.data:x}: UNCORR or TMR set"
    assert tmr.data == 0, f"TMR_MISMATCH {tmr.data} without TMR upsets"
    if state["flips"]:
        assert corr.data & 0xFFFF_FFFF > 0, "upsets flipped, yet no corrected read counted"
    retired = sum(ch.retired for ch in env.model.chan)
    kinds = {}
    for result in env.model.retirements:
        name = ivm.OP_NAMES.get(ivm.decode(result.cmd).opcode, "illegal")
        kinds[name] = kinds.get(name, 0) + 1
    assert kinds.get("GATHER", 0) and kinds.get("SCATTER", 0), f"no gather or scatter: {kinds}"
    dut._log.info(f"seed {seed}: {retired} commands retired ({kinds}), {state['flips']} upsets, "
                  f"{state['window_ops']} window accesses, {state['resumes']} RESUME/FLUSH, "
                  f"{state['housekeeping']} idle-channel reconfigurations, "
                  f"ECC_CORR {corr.data & 0xFFFF_FFFF}, {env.cycle} cycles")
    env.finish()
    return env


@cocotb.test()
async def test_random_seed1(dut):
    await random_stream(dut, 11, 120, 300)


@cocotb.test()
async def test_random_seed2(dut):
    await random_stream(dut, 12, 120, 100)


# ---------------------------------------------------------------------------
# (c) Bad input: rejections, Wishbone ERR cases, halting, RESUME and FLUSH
# ---------------------------------------------------------------------------
async def reject_case(env, chan, cmd, expect_err, what, good=None):
    """Push a bad command with a good one behind it; check the rejection,
    the halt, that nothing was written, then RESUME and the good one runs."""
    if good is None:
        good = command(ivm.OP_ADD, vd=300 + chan, vs1=10, vs2=20, count=8, tag=0xEE)
    before = env.model.retirements[:]
    env.push_ops(chan, cmd)
    env.push_ops(chan, good)
    await env.wait_until(lambda: env.model.chan[chan].halted, 2_000, f"{what} to be rejected")
    result = env.model.retirements[len(before)]
    assert (result.kind, result.err) == ("error", expect_err), f"{what}: model says {result}"
    await env.check_everything()  # STATUS halted, ERR_DETAIL, IRQ, RETIRED, pool untouched
    assert int(env.dut.irq_o.value) >> chan & 1, f"{what}: ERROR IRQ not raised"
    await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), ivm.IRQ_ERROR)
    await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_RESUME)
    await env.wait_retired(chan, env.model.chan[chan].retired + 1)
    await env.check_everything()


@cocotb.test()
async def test_rejections(dut):
    env = await new_env(dut)

    async def body():
        await env.load_pool({reg: (reg * 0x0101_0101_0101_0101) & ivm.WORD_MASK
                             for reg in range(0, 64)})
        base = dict(vd=40, vs1=10, vs2=20, count=8)
        cases = [
            (command(0, **base), ivm.ERR_ILLEGAL, "opcode 0"),
            (command(8, **base), ivm.ERR_ILLEGAL, "opcode 8"),
            (command(63, **base), ivm.ERR_ILLEGAL, "opcode 63"),
            (command(ivm.OP_ADD, rsvd_lo=0x100, **base), ivm.ERR_ILLEGAL, "reserved 55:47"),
            (command(ivm.OP_ADD, rsvd_hi=1, **base), ivm.ERR_ILLEGAL, "reserved 95:88"),
            (command(ivm.OP_AXPY, sf=1, **base), ivm.ERR_ILLEGAL, "sf on AXPY"),
            (command(ivm.OP_GATHER, vd=40, vs1=10, vs2=20, count=8, scalar=8, sf=1), ivm.ERR_ILLEGAL,
             "GATHER scalar form"),
            (command(ivm.OP_SCATTER, vd=40, vs1=10, vs2=20, count=8, scalar=8, sf=1),
             ivm.ERR_ILLEGAL, "SCATTER scalar form"),
            # The scalar form is illegal at either element width.
            (command(ivm.OP_AXPY, sf=1, ew16=1, **base), ivm.ERR_ILLEGAL, "sf on AXPY, int16"),
            (command(ivm.OP_GATHER, vd=40, vs1=10, vs2=20, count=8, scalar=8, sf=1, ew16=1),
             ivm.ERR_ILLEGAL, "GATHER scalar form, int16"),
            (command(ivm.OP_SCATTER, vd=40, vs1=10, vs2=20, count=8, scalar=8, sf=1, ew16=1),
             ivm.ERR_ILLEGAL, "SCATTER scalar form, int16"),
            (command(ivm.OP_ADD, vd=505, vs1=10, vs2=20, count=64), ivm.ERR_RANGE, "tail = NREG"),
            (command(ivm.OP_ADD, vd=512, vs1=10, vs2=20, count=1), ivm.ERR_RANGE, "head = NREG"),
            (command(ivm.OP_ADD, vd=40, vs1=0x1FFF, vs2=20, count=1), ivm.ERR_RANGE, "head 8191"),
            (command(ivm.OP_ADD, vd=40, vs1=10, vs2=20, count=0xFFFFFF), ivm.ERR_RANGE,
             "count wraps 13 bits"),
            (command(ivm.OP_DOT, ew16=1, vd=600, vs1=10, vs2=20, count=4), ivm.ERR_RANGE,
             "DOT vd past the pool"),
            (command(ivm.OP_ADD, vd=41, vs1=40, vs2=20, count=16), ivm.ERR_OVERLAP, "vd = vs1 + 1"),
            (command(ivm.OP_SUB, ew16=1, vd=40, vs1=10, vs2=39, count=8), ivm.ERR_OVERLAP,
             "vs2 tail = vd head"),
        ]
        # Gather/scatter ranges: vs1 (gather) or vd (scatter) spans s
        # elements, vs2 count 16-bit indices; vd must overlap neither.
        cases += [
            (command(ivm.OP_GATHER, vd=40, vs1=10, vs2=500, count=64, scalar=8), ivm.ERR_RANGE,
             "GATHER indices past the pool"),
            (command(ivm.OP_GATHER, vd=40, vs1=500, vs2=20, count=8, scalar=8 * 13),
             ivm.ERR_RANGE, "GATHER source length past the pool"),
            (command(ivm.OP_SCATTER, vd=500, vs1=10, vs2=20, count=8, scalar=8 * 13),
             ivm.ERR_RANGE, "SCATTER destination length past the pool"),
            (command(ivm.OP_GATHER, vd=40, vs1=10, vs2=39, count=8, scalar=8), ivm.ERR_OVERLAP,
             "GATHER vd overlaps the indices"),
            (command(ivm.OP_SCATTER, ew16=1, vd=40, vs1=42, vs2=20, count=4, scalar=4 * 3),
             ivm.ERR_OVERLAP, "SCATTER vd (s elements) overlaps vs1"),
        ]
        for number, (cmd, err, what) in enumerate(cases):
            await reject_case(env, number % 8, cmd, err, what)
        # WINDOW: vd outside the write window, a source outside the read window,
        # inclusive limits.
        inside = command(ivm.OP_ADD, vd=40, vs1=10, vs2=20, count=8, tag=0xEF)
        for cmd, what in (
                (command(ivm.OP_ADD, vd=40, vs1=10, vs2=20, count=24), "vd tail past write limit"),
                (command(ivm.OP_ADD, vd=39, vs1=10, vs2=20, count=8), "vd head below write base"),
                (command(ivm.OP_ADD, vd=40, vs1=9, vs2=20, count=16), "vs1 head below read base"),
                (command(ivm.OP_ADD, vd=40, vs1=10, vs2=27, count=16), "vs2 tail past read limit"),
                (command(ivm.OP_DOT, vd=42, vs1=10, vs2=20, count=8), "DOT vd outside")):
            await env.set_windows(3, (10, 27), (40, 41))
            await reject_case(env, 3, cmd, ivm.ERR_WINDOW, what, good=inside)
        # Inclusive edges start: vd 40..41, vs1 10..11, vs2 26..27.
        await env.set_windows(3, (10, 27), (40, 41))
        env.push_ops(3, command(ivm.OP_ADD, vd=40, vs1=10, vs2=26, count=16, tag=0x33))
        await env.wait_retired(3, env.model.chan[3].retired + 1)
        assert env.model.retirements[-1].kind == "done"
        await env.set_windows(3, (0, NREG - 1), (0, NREG - 1))
        # Zero count starts even with an empty window and past-the-pool heads.
        await env.set_windows(4, (5, 4), (5, 4))
        env.push_ops(4, command(ivm.OP_ADD, vd=0x1FFF, vs1=0x1FFF, vs2=0x1FFF, count=0, tag=0x44))
        await env.wait_retired(4, env.model.chan[4].retired + 1)
        assert env.model.retirements[-1].kind == "done"
        # FLUSH drops the queue behind a rejected command; nothing of it runs.
        bad = command(ivm.OP_ADD, vd=600, count=8, tag=0x55)
        env.push_ops(5, bad)
        await env.wait_until(lambda: env.model.chan[5].halted, 2_000, "halt")
        for number in range(4):
            env.push_ops(5, command(ivm.OP_ADD, vd=200 + number, vs1=10, vs2=20, count=8,
                                    tag=0x60 + number))
        await env.check_everything()      # FIFO_LEVEL 4, FIFO_FULL, still halted
        env.push_ops(5, command(ivm.OP_ADD, vd=210, vs1=10, vs2=20, count=8))  # full: ERR
        await env.drain()
        await env.write(ivm.chan_addr(5, ivm.CONTROL), ivm.CONTROL_FLUSH)
        await env.cycles(200)
        await env.check_everything()      # idle, level 0, pool 200..203 untouched
        # Nothing of the flushed commands may ever retire.
        assert all(r.tag < 0x60 or r.tag > 0x63 for r in env.model.retirements)
        # CMD_ECC: a FIFO entry with an uncorrectable payload is rejected. The
        # entry is queued behind a rejected command, then two bits of its
        # stored low half are flipped in every written command store row of
        # the channel's slots and in the head register (which of them holds
        # it is the pointers' business: the entry may be the head). The bits
        # are in vd_head and vs1_head, not in the tag, which the rejection
        # reports as it reads.
        env.push_ops(6, command(ivm.OP_ADD, vd=600, count=8, tag=0x65))
        await env.wait_until(lambda: env.model.chan[6].halted, 2_000, "halt")
        env.push_ops(6, command(ivm.OP_ADD, vd=306, vs1=10, vs2=20, count=8, tag=0x66))
        await env.drain()
        await env.cycles(4)                 # the store's push buffer has written it
        payload = FifoPayload(dut, 6, env.fifo_depth)
        for slot in [payload.HEAD, *range(env.fifo_depth)]:
            if payload.codeword(slot, "lo") is not None:
                payload.flip(slot, "lo", [9, 30])
        env.model.fifo_ecc_error(6, 0)
        await env.write(ivm.chan_addr(6, ivm.IRQ_STATUS), 0x7)
        await env.write(ivm.chan_addr(6, ivm.CONTROL), ivm.CONTROL_RESUME)
        await env.wait_until(lambda: env.model.chan[6].halted, 2_000, "CMD_ECC rejection")
        assert env.model.retirements[-1].err == ivm.ERR_CMD_ECC
        await env.check_everything()
        await env.write(ivm.chan_addr(6, ivm.CONTROL), ivm.CONTROL_RESUME)
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 200_000)
    env.finish()


@cocotb.test()
async def test_bus_errors(dut):
    env = await new_env(dut)

    async def body():
        await env.load_pool({reg: 0x1111_0000_0000_0000 | reg for reg in range(0, 400)})
        # Partial SEL on every kind of target.
        for sel in (0x00, 0x01, 0x0F, 0x7F, 0xFE, 0x80):
            for adr in (ivm.chan_addr(0, ivm.CMD_LO), ivm.chan_addr(1, ivm.STATUS),
                        ivm.global_addr(ivm.G_ID), ivm.global_addr(ivm.G_SCRUB_CTRL), ivm.pool_addr(3)):
                env.submit(False, adr, sel=sel)
                env.submit(True, adr, 0x1234, sel=sel)
        # Misaligned addresses in every region.
        for low in range(1, 8):
            for adr in (ivm.chan_addr(2, ivm.CMD_LO), ivm.chan_addr(2, ivm.IRQ_ENABLE),
                        ivm.global_addr(ivm.G_SCRUB_CTRL), ivm.pool_addr(5)):
                env.submit(False, adr + low)
                env.submit(True, adr + low, 0xFFFF)
        # Unmapped offsets of every page, and past the pool.
        for chan in range(8):
            for offset in range(ivm.CHAN_LAST + 8, ivm.CHAN_PAGE, 8):
                env.submit(False, ivm.chan_addr(chan, offset))
                env.submit(True, ivm.chan_addr(chan, offset), 1)
        for offset in range(ivm.GLOBAL_LAST + 8, 0x800, 0x48):
            env.submit(False, ivm.global_addr(offset))
            env.submit(True, ivm.global_addr(offset), 1)
        for reg in (NREG, NREG + 1, 1000, 0x1BFF, (0x10000 - ivm.POOL_BASE) // 8 - 1):
            env.submit(False, ivm.pool_addr(reg))
            env.submit(True, ivm.pool_addr(reg), 1)
        # Writes to read-only registers.
        for chan in (0, 7):
            for offset in ivm.CHAN_READ_ONLY:
                env.submit(True, ivm.chan_addr(chan, offset), 0xFFFF_FFFF)
        for offset in ivm.GLOBAL_READ_ONLY:
            env.submit(True, ivm.global_addr(offset), 0xFFFF_FFFF)
        await env.drain()
        await env.check_everything()   # no side effect anywhere
        # Registers answer back to back, one per cycle.
        ops = [env.submit(False, ivm.chan_addr(c, ivm.RD_WINDOW)) for c in range(8)]
        await env.drain()
        gaps = {later.resp_cycle - earlier.resp_cycle for earlier, later in zip(ops, ops[1:])}
        assert gaps == {1}, f"register reads not back to back: gaps {gaps}"
        assert ops[0].resp_cycle == ops[0].accept_cycle + 1, "register response not next cycle"
        # RW registers read back; CONTROL reads 0; CMD staging.
        await env.write(ivm.chan_addr(6, ivm.IRQ_ENABLE), 0xFF)
        await env.write(ivm.chan_addr(6, ivm.CMD_LO), 0x0123_4567_89AB_CDEF)
        await env.write(ivm.global_addr(ivm.G_FAULT_IRQ_ENABLE), 0x7)
        await env.write(ivm.global_addr(ivm.G_SCRUB_CTRL), 0)
        await env.write(ivm.global_addr(ivm.G_SCRUB_CTRL), 1)
        await env.write(ivm.chan_addr(6, ivm.IRQ_ENABLE), ivm.IRQ_ERROR)
        await env.write(ivm.global_addr(ivm.G_FAULT_IRQ_ENABLE), 0x1)
        await env.check_everything()
        # LOCK: windows writable until locked; writing 0 does not unlock.
        await env.set_windows(2, (0, 99), (0, 99))
        await env.write(ivm.chan_addr(2, ivm.LOCK), 1)
        await env.write(ivm.chan_addr(2, ivm.LOCK), 0)
        await env.write(ivm.chan_addr(2, ivm.RD_WINDOW), 0)        # ERR
        await env.write(ivm.chan_addr(2, ivm.WR_WINDOW), 5 << 32)  # ERR
        await env.check_everything()
        # The locked window still guards: a command outside it is rejected.
        env.push_ops(2, command(ivm.OP_ADD, vd=150, vs1=10, vs2=20, count=8, tag=0x21))
        await env.wait_until(lambda: env.model.chan[2].halted, 2_000, "window rejection")
        await env.check_everything()
        # Push to a full FIFO of the halted channel: ERR, CMD_HI unchanged.
        for number in range(4):
            env.push_ops(2, command(ivm.OP_ADD, vd=number, vs1=10, vs2=20, count=8, tag=number))
        env.push_ops(2, command(ivm.OP_ADD, vd=9, vs1=10, vs2=20, count=8, tag=9))
        await env.drain()
        await env.check_everything()
        await env.write(ivm.chan_addr(2, ivm.IRQ_STATUS), 0x7)
        await env.write(ivm.chan_addr(2, ivm.CONTROL), ivm.CONTROL_RESUME)
        await env.wait_quiescent()
        await env.check_everything()
        # Pool window write inside an active command's ranges: ERR, in vd and
        # in a source; outside: ACK. The command is long, so it stays active.
        long_cmd = command(ivm.OP_ADD, ew16=1, vd=0, vs1=128, vs2=256, count=4 * 128, tag=0x77)
        env.push_ops(0, long_cmd)
        await env.wait_until(lambda: env.model.chan[0].head_started, 2_000, "start")
        hits = [env.submit(True, ivm.pool_addr(reg), 0xBAD) for reg in (5, 127, 130, 383)]
        miss = env.submit(True, ivm.pool_addr(384), 0x600D)
        hits.append(env.submit(True, ivm.pool_addr(0), 0xBAD))
        await env.drain()
        assert all(op.kind == "err" for op in hits) and miss.kind == "ack"
        await env.wait_retired(0, env.model.chan[0].retired + 1)
        retire_cycle = env.retire_log[-1][0]
        assert retire_cycle > max(op.resp_cycle for op in hits) + SETTLE, "test inconclusive"
        # Pool window read of an uncorrectable word: ERR, counted.
        env.flip_double(450)
        await env.read(ivm.pool_addr(450))
        uncorr = await env.read(ivm.global_addr(ivm.G_ECC_UNCORR), check=False)
        last = await env.read(ivm.global_addr(ivm.G_ECC_LAST), check=False)
        fault = await env.read(ivm.global_addr(ivm.G_FAULT_IRQ_STATUS), check=False)
        assert uncorr.data >= 1, "uncorrectable window read not counted"
        assert fault.data & 1 and int(dut.irq_fault_o.value), "fault IRQ not raised"
        assert last.data >> 31 & 1 and last.data >> 28 & 1, f"ECC_LAST 0x{last.data:x}"
        await env.write(ivm.pool_addr(450), 0x4500)      # rewriting repairs it
        await env.read(ivm.pool_addr(450))
        # CYC dropped with a window read pending: no response, bus still works.
        # (The environment fails any response seen while CYC is low.)
        op = env.submit(False, ivm.pool_addr(7), check=False)
        await env.wait_until(lambda: op.accept_cycle is not None, 100, "accept")
        env.outstanding.clear()
        env.drop_cyc_cycles = 12
        await env.cycles(14)
        await env.wait_until(lambda: not int(dut.wb_stall_o.value), 50, "STALL to fall")
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 100_000)
    env.finish()


# ---------------------------------------------------------------------------
# (d) Corner cases
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_preempted_writer_and_waiting_reader(dut):
    """Channel 0 writes 128 registers while channel 2 runs beside it (so 0 is
    preempted by slices); channel 1, pushed after 0 started, reads 0's
    destination and must wait on the hazard until 0 retires."""
    env = await new_env(dut)
    slices = []

    def slice_hook(cycle):
        if int(dut.seq_obs_valid.value):
            chan = int(dut.seq_obs_chan.value)
            if not slices or slices[-1][1] != chan:
                slices.append((cycle, chan))

    async def body():
        rng = np.random.default_rng(5)
        await env.load_pool({reg: int(word) for reg, word in enumerate(
            rng.integers(0, 1 << 62, NREG, dtype=np.uint64))})
        env.cycle_hooks.append(slice_hook)
        env.push_ops(0, command(ivm.OP_ADD, ew16=1, vd=0, vs1=128, vs2=256, count=4 * 128, tag=1))
        env.push_ops(2, command(ivm.OP_MUL, vd=384, vs1=129, vs2=257, count=8 * 64, tag=2))
        await env.wait_until(lambda: env.model.chan[0].head_started, 2_000, "writer start")
        await env.cycles(100)
        env.push_ops(1, command(ivm.OP_SUB, ew16=1, vd=448, vs1=60, vs2=300, count=4 * 32, tag=3))
        await env.cycles(40)
        status = await env.read(ivm.chan_addr(1, ivm.STATUS), check=False)
        assert status.data & 0x7 == ivm.CH_WAITING, f"reader STATE {status.data & 7}, not WAITING"
        assert env.model.chan[0].head_started and env.model.chan[0].fifo
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 60_000)
    retire = {chan: cycle for cycle, chan, _, _ in env.retire_log}
    start = {chan: cycle for cycle, chan in env.start_log}
    # The DONE event is registered after the retirement, so a start verdict in
    # that same cycle already follows the retirement.
    assert start[1] >= retire[0], f"reader started at {start[1]}, writer retired at {retire[0]}"
    writer_slices = [cycle for cycle, owner in slices if owner == 0 and cycle < retire[0]]
    assert len(writer_slices) >= 2, "the writer was never preempted"
    dut._log.info(f"writer preempted {len(writer_slices) - 1} times; reader started "
                  f"{start[1] - retire[0]} cycles after the writer retired")
    env.finish()


CHK_WAIT = 0                  # chk_verdict_e value of a wait


@cocotb.test()
async def test_waiting_reader_not_overtaken(dut):
    """Channel 0's reader waits on channel 1's write to its source; channel 1
    then queues three more writes to the same registers. The reader holds the
    older reservation: the retire order is writer 1, reader, writers 2 to 4,
    and the reader's result is computed from the first write's data. In the
    second round the reader's other source is written by a longer command on
    channel 7, so the reader still waits when writer 1 retires and writer 2
    is already at the head of its queue: only the reservation keeps writer 2
    from overtaking."""
    env = await new_env(dut)
    waits = []

    def wait_hook(cycle):
        if int(dut.sched_chk_valid.value) and int(dut.chk_sched_verdict.value) == CHK_WAIT:
            waits.append((cycle, int(dut.sched_chk_chan.value)))

    rng = np.random.default_rng(17)
    count = 4 * 32                        # int16: R = 0..31
    reader_count = 4 * 16                 # reads R's first 16 registers and 384..399
    a_vec, b_vec, c_vec = (random_elements(rng, 4 * 64, 16).astype(np.int16) for _ in range(3))
    with np.errstate(over="ignore"):
        first_write = (a_vec[:count] + b_vec[:count]).astype(np.int16)
        second_source = {False: c_vec[:reader_count],
                         True: (a_vec[:reader_count] * np.int16(3)).astype(np.int16)}
        want_reader = {late: (first_write[:reader_count] - src).astype(np.int16)
                       for late, src in second_source.items()}
        want_last = (a_vec[:count] + np.int16(-5)).astype(np.int16)
    checked = []

    async def round_trip(number, late_source):
        tag = 0x10 * number
        writers = [command(ivm.OP_ADD, ew16=1, vd=0, vs1=128, vs2=256, count=count, tag=tag + 1),
                   command(ivm.OP_MUL, ew16=1, vd=0, vs1=128, vs2=256, count=count, tag=tag + 2),
                   command(ivm.OP_SUB, ew16=1, vd=0, vs1=256, vs2=128, count=count, tag=tag + 3),
                   command(ivm.OP_ADD, ew16=1, sf=1, vd=0, vs1=128, count=count, scalar=-5,
                           tag=tag + 4)]
        reader = command(ivm.OP_SUB, ew16=1, vd=448, vs1=0, vs2=384, count=reader_count,
                         tag=tag + 8)
        await load_vector(env, 384, c_vec[:reader_count], 16)

        def reader_hook(cycle, chan, result):
            if chan == 0 and result.tag == tag + 8:
                got = backdoor_elements(env, 448, reader_count, 16)
                want = want_reader[late_source].astype(np.int64)
                if not np.array_equal(got, want):
                    env.fail(f"round {number}: reader result differs from the first write's "
                             f"data at element {int(np.flatnonzero(got != want)[0])}")
                checked.append(cycle)

        env.retire_hooks.append(reader_hook)
        env.push_ops(1, writers[0])
        await env.wait_until(lambda: env.model.chan[1].head_started, 2_000, "writer 1 start")
        if late_source:
            # 384..431 = 3 x 128..175, longer than writer 1 and started after it.
            env.push_ops(7, command(ivm.OP_MUL, ew16=1, sf=1, vd=384, vs1=128, count=4 * 48,
                                    scalar=3, tag=tag + 9))
            await env.wait_until(lambda: env.model.chan[7].head_started, 2_000, "writer 7 start")
        first_wait = len(waits)
        env.push_ops(0, reader)
        await env.wait_until(lambda: any(chan == 0 for _, chan in waits[first_wait:]), 200,
                             "the reader's WAIT")
        for cmd in writers[1:]:
            env.push_ops(1, cmd)
        await env.drain()
        assert env.model.chan[1].head_started and len(env.model.chan[1].fifo) == 4, (
            "test needs writer 1 still running behind the queued writers")
        await env.check_everything(bus_pool=True)
        env.retire_hooks.remove(reader_hook)
        got_last = backdoor_elements(env, 0, count, 16)
        assert np.array_equal(got_last, want_last.astype(np.int64)), "R differs from writer 4"
        mine = [(cycle, chan, result) for cycle, chan, _, result in env.retire_log
                if result.tag >> 4 == number]
        order = [result.tag & 0xF for _, _, result in mine]
        want_order = [1, 9, 8, 2, 3, 4] if late_source else [1, 8, 2, 3, 4]
        assert order == want_order, (
            f"round {number}: retire order {order} (1..4 writers, 8 the reader, 9 channel 7), "
            f"expected {want_order}")
        retire_w1 = mine[0][0]
        retire_reader = next(cycle for cycle, chan, result in mine if chan == 0)
        starts_1 = [cycle for cycle, chan in env.start_log if chan == 1 and cycle >= retire_w1]
        start_reader = [cycle for cycle, chan in env.start_log if chan == 0][-1]
        assert retire_w1 <= start_reader < starts_1[0], (
            f"round {number}: reader started at {start_reader}; writer 1 retired at "
            f"{retire_w1}, writer 2 started at {starts_1[0]}")
        assert starts_1[0] >= retire_reader, "writer 2 started before the reader retired"
        dut._log.info(f"round {number}: reader started {start_reader - retire_w1} cycles after "
                      f"writer 1 retired, writer 2 {starts_1[0] - start_reader} cycles after it")

    async def body():
        await load_vector(env, 128, a_vec, 16)
        await load_vector(env, 256, b_vec, 16)
        env.cycle_hooks.append(wait_hook)
        await round_trip(0, late_source=False)
        await round_trip(1, late_source=True)

    await env.guarded(body(), 30_000)
    assert len(checked) == 2, f"the reader's result was checked {len(checked)} times of 2"
    env.finish()


class RawRequest:
    """A request driven by the reset test's own master, and its expectation."""

    def __init__(self, we, adr, dat, kind, value=None):
        self.we, self.adr, self.dat = we, adr, dat
        self.kind, self.value = kind, value
        self.got = None
        self.data = None


def raw_requests(env):
    model = env.model
    return [
        RawRequest(0, ivm.global_addr(ivm.G_ID), 0, "ack", ivm.ID_VALUE),
        RawRequest(0, ivm.global_addr(ivm.G_PARAMS), 0, "ack", model.params_word()),
        RawRequest(1, ivm.chan_addr(3, ivm.IRQ_ENABLE), ivm.IRQ_ERROR, "ack"),
        RawRequest(0, ivm.chan_addr(3, ivm.IRQ_ENABLE), 0, "ack", ivm.IRQ_ERROR),
        RawRequest(0, ivm.chan_addr(2, ivm.RD_WINDOW) + 4, 0, "err"),
        RawRequest(0, ivm.chan_addr(5, ivm.RETIRED), 0, "ack", 0),
        RawRequest(0, ivm.pool_addr(17), 0, "ack", 0),
        RawRequest(0, ivm.global_addr(0x7F8), 0, "err"),
        RawRequest(0, ivm.chan_addr(7, ivm.LOCK), 0, "ack", 0),
    ]


async def reset_with_bus_busy(env, reset_cycles, release_fraction, rounds):
    """Assert rst_ni, present requests back to back from the first cycle of
    reset on, release rst_ni mid-cycle, keep presenting. Every request is
    either refused by STALL or accepted and answered once, in order; STALL is
    high until the reset synchroniser lets go (second edge after release)."""
    dut = env.dut
    clk = dut.clk_i
    pending = [req for _ in range(rounds) for req in raw_requests(env)]
    outstanding = []
    answered = []
    problems = []
    release = {"edges": None}

    await RisingEdge(clk)
    await Timer(CLOCK_PS // 3, unit="ps")
    env.in_reset = True
    dut.rst_ni.value = 0

    async def releaser():
        for _ in range(reset_cycles):
            await RisingEdge(clk)
        await Timer(int(CLOCK_PS * release_fraction), unit="ps")
        dut.rst_ni.value = 1
        release["edges"] = 0
        while True:
            await RisingEdge(clk)
            release["edges"] += 1

    task = cocotb.start_soon(releaser())
    await RisingEdge(clk)
    limit = reset_cycles + 2 * env.nreg + 200
    presented = None
    for cycle in range(limit):
        if presented is None and pending:
            presented = pending.pop(0)
        dut.wb_cyc_i.value = int(presented is not None or bool(outstanding))
        dut.wb_stb_i.value = int(presented is not None)
        if presented is not None:
            dut.wb_we_i.value = presented.we
            dut.wb_adr_i.value = presented.adr
            dut.wb_dat_i.value = presented.dat
            dut.wb_sel_i.value = 0xFF
        await ReadOnly()
        in_reset = int(dut.rst_ni.value) == 0 or release["edges"] is None or release["edges"] < 2
        stall = int(dut.wb_stall_o.value)
        ack, err = int(dut.wb_ack_o.value), int(dut.wb_err_o.value)
        if in_reset and not stall:
            problems.append(f"cycle {cycle}: STALL low in reset (release edges {release['edges']})")
        if ack or err:
            if not outstanding:
                problems.append(f"cycle {cycle}: {'ACK' if ack else 'ERR'} with nothing accepted")
            else:
                req = outstanding.pop(0)
                req.got = "ack" if ack else "err"
                req.data = dut.wb_dat_o.value.to_unsigned() if ack and not req.we else None
                answered.append(req)
        if presented is not None and not stall:
            outstanding.append(presented)    # accepted at the coming edge
            presented = None
        await RisingEdge(clk)
        if not pending and presented is None and not outstanding and release["edges"]:
            break
    else:
        problems.append(f"{len(outstanding)} accepted requests never answered; "
                        f"{len(pending)} never accepted")
    task.cancel()
    dut.wb_cyc_i.value = 0
    dut.wb_stb_i.value = 0
    for req in answered:
        if req.got != req.kind:
            problems.append(f"0x{req.adr:04x}: {req.got.upper()}, expected {req.kind.upper()}")
        elif req.value is not None and req.data != req.value:
            problems.append(f"0x{req.adr:04x}: read 0x{req.data:x}, expected 0x{req.value:x}")
    assert not problems, "; ".join(problems[:6])
    return len(answered)


@cocotb.test()
async def test_bus_requests_around_reset(dut):
    """Requests presented during reset and in the cycles right after rst_ni
    rises are never accepted without a response: STALL stays high until the
    block leaves reset, then every accepted request is answered in order;
    afterwards the block works normally."""
    env = TopEnv(dut, drive_bus=False)
    await env.start()
    answered = []

    async def body():
        for reset_cycles, fraction in ((1, 0.2), (2, 0.5), (3, 0.8), (5, 0.35)):
            answered.append(await reset_with_bus_busy(env, reset_cycles, fraction, rounds=2))
        env.model.reset()
        env.irq_write_cycle = [-(10 ** 9)] * env.channels
        env.last_event = [env.cycle] * env.channels
        env.recent_retired.clear()
        env.irq_rise = [None] * env.channels
        env.drive_bus = True
        env.in_reset = False
        await env.check_everything(bus_pool=True)
        env.push_ops(4, command(ivm.OP_ADD, vd=300, vs1=0, vs2=8, count=64, tag=0x44))
        await env.check_everything()

    await env.guarded(body(), 20_000)
    assert all(count == 2 * len(raw_requests(env)) for count in answered), answered
    env.finish()


@cocotb.test()
async def test_double_bit_upset_in_dot_operand(dut):
    env = await new_env(dut)

    async def body():
        rng = np.random.default_rng(9)
        await env.load_pool({reg: int(word) for reg, word in enumerate(
            rng.integers(0, 1 << 62, 300, dtype=np.uint64))})
        await env.write(ivm.chan_addr(4, ivm.IRQ_ENABLE), ivm.IRQ_DONE | ivm.IRQ_ERROR)
        env.flip_double(70)           # in vs1 of the dot below (64..127)
        env.push_ops(4, command(ivm.OP_DOT, ew16=1, vd=200, vs1=64, vs2=128, count=4 * 64,
                                tag=0x4D))
        await env.wait_until(lambda: env.model.chan[4].halted, 5_000, "abort")
        result = env.model.retirements[-1]
        assert (result.err, result.written) == (ivm.ERR_UNCORRECTABLE, 0)
        await env.check_everything()  # ERR_DETAIL 5, written 0, halted, vd untouched
        assert int(dut.irq_o.value) >> 4 & 1, "ERROR IRQ not raised"
        assert int(dut.irq_fault_o.value), "fault IRQ not raised"
        fault = await env.read(ivm.global_addr(ivm.G_FAULT_IRQ_STATUS), check=False)
        assert fault.data & 1, "FAULT_IRQ_STATUS.UNCORR not set"
        # An element-wise abort part way: poison vs2 register 5 of 16.
        env.flip_double(165, bits=(0, 70))
        env.push_ops(6, command(ivm.OP_ADD, vd=220, vs1=10, vs2=160, count=8 * 16, tag=0x6A))
        await env.wait_until(lambda: env.model.chan[6].halted, 5_000, "abort")
        assert env.model.retirements[-1].written == 5
        await env.check_everything()
        # A poisoned old destination word: the partial last register of vd
        # (27 int8 elements, 3 lanes of register 263) is read for its merge.
        env.flip_double(263, bits=(3, 41))
        env.push_ops(5, command(ivm.OP_ADD, vd=260, vs1=270, vs2=280, count=27, tag=0x5A))
        await env.wait_until(lambda: env.model.chan[5].halted, 5_000, "abort")
        assert env.model.retirements[-1].err == ivm.ERR_UNCORRECTABLE
        await env.check_everything()
        # Repair the words, resume both channels, run them again.
        await env.write(ivm.pool_addr(70), 0x70)
        await env.write(ivm.pool_addr(165), 0x165)
        await env.write(ivm.pool_addr(263), 0x263)
        for chan in (4, 6):
            await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
            await env.write(ivm.chan_addr(chan, ivm.CONTROL), ivm.CONTROL_RESUME)
        env.push_ops(4, command(ivm.OP_DOT, ew16=1, vd=200, vs1=64, vs2=128, count=4 * 64, tag=0x4E))
        env.push_ops(6, command(ivm.OP_ADD, vd=220, vs1=10, vs2=160, count=8 * 16, tag=0x6B))
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 40_000)
    env.finish()


@cocotb.test()
async def test_reset_with_eight_commands_in_flight(dut):
    env = await new_env(dut)

    async def body():
        await env.load_pool({reg: (0x0102_0304_0506_0708 * (reg + 1)) & ivm.WORD_MASK
                             for reg in range(NREG)})
        for chan in range(8):
            env.push_ops(chan, command(ivm.OP_ADD, vd=128 + 48 * chan, vs1=0, vs2=64, count=8 * 48,
                                       tag=chan))
            env.push_ops(chan, command(ivm.OP_DOT, vd=128 + 48 * chan, vs1=0, vs2=64, count=8 * 48,
                                       tag=0x80 + chan))
        await env.drain()
        await env.wait_until(lambda: sum(ch.head_started for ch in env.model.chan) >= 4, 5_000,
                             "commands to start")
        await env.cycles(300)
        in_flight = sum(len(ch.fifo) for ch in env.model.chan)
        assert in_flight >= 8, f"only {in_flight} commands in flight at reset"
        env.flip_single()          # a stored upset survives reset until zeroize clears it
        await env.reset()
        await env.check_everything(bus_pool=True)  # reset values, pool zeroized
        # Everything works again.
        await env.load_pool({reg: reg * 3 for reg in range(128)})
        for chan in range(8):
            env.push_ops(chan, command(ivm.OP_ADD, vd=128 + 48 * chan, vs1=0, vs2=64, count=8 * 48,
                                       tag=0x40 + chan))
        await env.check_everything(bus_pool=True)

    await env.guarded(body(), 60_000)
    env.finish()


# ---------------------------------------------------------------------------
# (e) Targets
# ---------------------------------------------------------------------------
async def measure(env, chan, cmd, max_cycles=5_000):
    """Cycles from the CMD_HI ACK to the DONE IRQ of one command."""
    await env.write(ivm.chan_addr(chan, ivm.IRQ_STATUS), 0x7)
    await env.cycles(2)
    env.irq_rise[chan] = None
    push = await env.push(chan, cmd)
    await env.wait_until(lambda: env.irq_rise[chan] is not None, max_cycles, "DONE IRQ")
    await env.wait_quiescent()
    assert env.model.retirements[-1].kind == "done"
    return env.irq_rise[chan] - push.resp_cycle


TARGETS_FILE = Path(__file__).resolve().parents[2] / "build" / "targets.txt"


def record_target(line):
    """Log a measured figure and keep it for `make test` to print at the end."""
    cocotb.log.info("target " + line)
    TARGETS_FILE.parent.mkdir(parents=True, exist_ok=True)
    with TARGETS_FILE.open("a") as handle:
        handle.write(line + "\n")


@cocotb.test()
async def test_latency_targets(dut):
    env = await new_env(dut)
    results = []

    async def body():
        rng = np.random.default_rng(3)
        await env.load_pool({reg: int(word) for reg, word in enumerate(
            rng.integers(0, 1 << 62, NREG, dtype=np.uint64))})
        chan = 5
        await env.write(ivm.chan_addr(chan, ivm.IRQ_ENABLE), ivm.IRQ_DONE | ivm.IRQ_ERROR)
        for regs in (1, 2, 3, 16, 17, 64, 100, 170, 256):
            for ew16, op in ((1, ivm.OP_ADD), (0, ivm.OP_AXPY)):
                lanes = 4 if ew16 else 8
                if regs <= 170:
                    cmd = command(op, vd=0, vs1=170, vs2=340, count=lanes * regs, ew16=ew16,
                                  scalar=3)
                else:  # 3R slots need vd = vs1 beyond NREG / 3
                    cmd = command(op, vd=0, vs1=0, vs2=256, count=lanes * regs, ew16=ew16,
                                  scalar=3)
                cycles = await measure(env, chan, cmd)
                results.append(("elementwise", regs, cycles, 3 * regs + 24))
            # Partial last register (the destination is read too).
            cmd = command(ivm.OP_SUB, vd=0, vs1=170, vs2=340, count=8 * regs - 3 if regs <= 170
                          else 8 * 170 - 3)
            r_eff = min(regs, 170)
            results.append(("elementwise tail", r_eff, await measure(env, chan, cmd), 3 * r_eff + 24))
        for regs in (1, 2, 16, 64, 128, 256):
            for ew16 in (0, 1):
                lanes = 4 if ew16 else 8
                cmd = command(ivm.OP_DOT, vd=511 if regs < 256 else 0, vs1=0, vs2=256,
                              count=lanes * regs, ew16=ew16)
                results.append(("dot", regs, await measure(env, chan, cmd), 2 * regs + 24))
        await env.check_everything()

    await env.guarded(body(), 200_000)
    failed = []
    for kind, regs, cycles, target in results:
        record_target(f"{kind:17s} R={regs:3d}: {cycles:4d} cycles (target {target})")
        if cycles > target:
            failed.append(f"{kind} R={regs}: {cycles} > {target}")
    env.finish()
    assert not failed, "latency target missed: " + "; ".join(failed)


@cocotb.test()
async def test_slice_wait_and_scrub_sweep(dut):
    """Eight channels saturated with 48-register element-wise commands for
    more than two scrub sweeps; the slice waits and the per-word scrub
    interval are measured from the sequencer and port grant signals."""
    env = await new_env(dut)
    scrub_seen = {}
    scrub_gaps = []
    sweep_starts = []
    slice_state = {"chan": None, "end": {}, "valid": False}
    waits = []

    def monitor(cycle):
        grants = int(dut.arb_src_grant.value)
        if grants >> SRC_SCRUB_BIT & 1:
            grant = int(dut.arb_pool_grant.value)
            addr = grant >> GRANT_ADDR_LSB & ((1 << GRANT_ADDR_W) - 1)
            if addr in scrub_seen:
                scrub_gaps.append((cycle - scrub_seen[addr], addr))
            scrub_seen[addr] = cycle
            if addr == 0:
                sweep_starts.append(cycle)
        valid = int(dut.seq_obs_valid.value)
        chan = int(dut.seq_obs_chan.value) if valid else None
        previous = slice_state["chan"]
        if chan != previous:
            if previous is not None:
                slice_state["end"][previous] = cycle
            if chan is not None and chan in slice_state["end"]:
                ended = slice_state["end"].pop(chan)
                waits.append((cycle - ended, chan, cycle))
            slice_state["chan"] = chan

    def retire_hook(cycle, chan, result):
        # A wait ends at the channel's next slice of the same command only.
        slice_state["end"].pop(chan, None)

    state = {"running": True}

    async def body():
        await env.load_pool({reg: (reg * 0x9E37_79B9_7F4A_7C15) & ivm.WORD_MASK
                             for reg in range(96)})
        env.cycle_hooks.append(monitor)
        env.retire_hooks.append(retire_hook)

        async def driver(chan):
            tag = 0
            while state["running"]:
                ch = env.model.chan[chan]
                await env.wait_until(lambda: len(ch.fifo) <= env.fifo_depth - 2, 100_000, "space")
                tag = (tag + 1) & 0xFF
                await env.push(chan, command(ivm.OP_ADD, ew16=1, vd=96 + 48 * chan, vs1=0, vs2=48,
                                             count=4 * 48, tag=tag))

        drivers = [cocotb.start_soon(driver(chan)) for chan in range(8)]
        await env.wait_until(lambda: len(sweep_starts) >= 3, 120_000, "three scrub sweeps")
        state["running"] = False
        for task in drivers:
            await task
        await env.check_everything()

    await env.guarded(body(), 150_000)
    max_wait = max(waits) if waits else (None, None, None)
    sweeps = [later - earlier for earlier, later in zip(sweep_starts, sweep_starts[1:])]
    worst_word = max(scrub_gaps) if scrub_gaps else (None, None)
    retired = sum(ch.retired for ch in env.model.chan)
    record_target(f"slice wait: max {max_wait[0]} cycles (channel {max_wait[1]} at "
                  f"{max_wait[2]}) over {len(waits)} waits, {retired} commands (target 400)")
    record_target(f"scrub: sweeps {sweeps} cycles, worst per-word interval "
                  f"{worst_word[0]} (word {worst_word[1]}) (target 40000)")
    env.finish()
    assert waits, "no slice waits observed"
    assert max_wait[0] <= 400, f"slice wait {max_wait[0]} > 400"
    assert len(scrub_seen) == NREG, f"only {len(scrub_seen)} words scrubbed"
    assert all(gap <= 40_000 for gap, _ in scrub_gaps), f"scrub interval {worst_word[0]} > 40000"
    assert all(sweep <= 40_000 for sweep in sweeps), f"sweep {sweeps} > 40000"
