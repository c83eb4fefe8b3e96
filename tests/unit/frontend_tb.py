"""cocotb tests of iv_frontend with behavioural neighbours (FIFOs, scheduler, group
checker, pool port and responses, scrubber, fix queue, TMR line). Expected values
come from RegMap, written from the specification's address map, errors and Wishbone
timing sections, and from the Python Hsiao code; a scoreboard checks every cycle.
"""
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import (Event, NextTimeStep, ReadOnly, RisingEdge, SimTimeoutError, Timer,
                             with_timeout)

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from model import hsiao  # noqa: E402

CLOCK_NS = 10
WORD_MASK = (1 << 64) - 1
COUNTER_MAX = (1 << 32) - 1
REG_MASK = (1 << 13) - 1
TB_RANGES = 4            # active ranges the wrapper's query model holds
READ_LATENCY = 3         # port grant to read response (specification: Wishbone timing)
PULSE_SLACK = 1          # a control, window or lock pulse: accept cycle or the next
HIT_SLACK = 2            # ERR of a window write at most two cycles after its query hit
# The pool window's port request is a flop: the range check of one cycle
# decides the request of the next (specification: Wishbone timing). A write
# may therefore be granted in the cycle its check first hits, never later.
IDLE_FREE_LIMIT = 2      # free port cycles a waiting window access may leave unused
VLEN = 64

# ---------------------------------------------------------------------------
# Address map (specification: Address map)
# ---------------------------------------------------------------------------
CHAN_PAGE = 0x100
GLOBAL_BASE = 0x0800
POOL_BASE = 0x1000

CMD_LO, CMD_HI, STATUS, ERR_DETAIL, IRQ_STATUS, IRQ_ENABLE, CONTROL, RD_WINDOW, WR_WINDOW, \
    LOCK, RETIRED = range(0x00, 0x58, 8)
CHAN_TYPE = {CMD_LO: "RW", CMD_HI: "RW", STATUS: "RO", ERR_DETAIL: "RO", IRQ_STATUS: "W1C",
             IRQ_ENABLE: "RW", CONTROL: "WO", RD_WINDOW: "RW", WR_WINDOW: "RW", LOCK: "RW",
             RETIRED: "RO"}
CHAN_NAME = {CMD_LO: "CMD_LO", CMD_HI: "CMD_HI", STATUS: "STATUS", ERR_DETAIL: "ERR_DETAIL",
             IRQ_STATUS: "IRQ_STATUS", IRQ_ENABLE: "IRQ_ENABLE", CONTROL: "CONTROL",
             RD_WINDOW: "RD_WINDOW", WR_WINDOW: "WR_WINDOW", LOCK: "LOCK", RETIRED: "RETIRED"}

G_ID, G_PARAMS, G_SCRUB_CTRL, G_SCRUB_STATUS, G_SCRUB_ERR, G_ECC_CORR, G_ECC_UNCORR, G_ECC_LAST, \
    G_FIX_STATUS, G_TMR_MISMATCH, G_FAULT_STATUS, G_FAULT_ENABLE, G_INIT_STATUS, \
    G_FIFO_CORR, G_GS_PARITY, G_DATA_ECC = range(0, 0x80, 8)
GLOBAL_TYPE = {G_ID: "RO", G_PARAMS: "RO", G_SCRUB_CTRL: "RW", G_SCRUB_STATUS: "RO",
               G_SCRUB_ERR: "RO", G_ECC_CORR: "RO", G_ECC_UNCORR: "RO", G_ECC_LAST: "RO",
               G_FIX_STATUS: "RO", G_TMR_MISMATCH: "RO", G_FAULT_STATUS: "W1C",
               G_FAULT_ENABLE: "RW", G_INIT_STATUS: "RO", G_FIFO_CORR: "RO", G_GS_PARITY: "RO",
               G_DATA_ECC: "RO"}
GLOBAL_NAME = {G_ID: "ID", G_PARAMS: "PARAMS", G_SCRUB_CTRL: "SCRUB_CTRL",
               G_SCRUB_STATUS: "SCRUB_STATUS", G_SCRUB_ERR: "SCRUB_ERR", G_ECC_CORR: "ECC_CORR",
               G_ECC_UNCORR: "ECC_UNCORR", G_ECC_LAST: "ECC_LAST", G_FIX_STATUS: "FIX_STATUS",
               G_TMR_MISMATCH: "TMR_MISMATCH", G_FAULT_STATUS: "FAULT_IRQ_STATUS",
               G_FAULT_ENABLE: "FAULT_IRQ_ENABLE", G_INIT_STATUS: "INIT_STATUS",
               G_FIFO_CORR: "FIFO_CORR", G_GS_PARITY: "GS_PARITY", G_DATA_ECC: "DATA_ECC"}
ID_VALUE = (0x0001_0000 << 32) | 0x4956_4543

IRQ_DONE, IRQ_ERROR, IRQ_FLAG = 1, 2, 4
FAULT_UNCORR, FAULT_TMR, FAULT_FIX_DROP = 1, 2, 4
CTRL_RESUME, CTRL_FLUSH, CTRL_CLEAR_FLAGS = 1, 2, 4

# Registers whose value follows neighbour inputs or events rather than bus
# writes alone: a read next to a change may see the value one cycle old.
CHAN_EVENT_REGS = (STATUS, ERR_DETAIL, IRQ_STATUS, RETIRED)
GLOBAL_EVENT_REGS = (G_SCRUB_STATUS, G_SCRUB_ERR, G_ECC_CORR, G_ECC_UNCORR, G_ECC_LAST,
                     G_FIX_STATUS, G_TMR_MISMATCH, G_FAULT_STATUS, G_INIT_STATUS, G_FIFO_CORR,
                     G_GS_PARITY, G_DATA_ECC)

# Pool port requesters and the ECC_LAST source codes (specification: Global page).
SRC_INIT, SRC_FIX, SRC_SCRUB, SRC_WQ, SRC_BUS, SRC_CMD, SRC_GS = range(7)

# Packed layouts of iv_pkg, MSB first in declaration order.
STATUS_LAYOUT = [("state", 3), ("err_code", 4), ("err_tag", 8), ("err_written", 13), ("tag", 8),
                 ("next_step", 13), ("written", 13), ("flags", 2)]
RSP_LAYOUT = [("valid", 1), ("src", 3), ("addr", 13), ("tag", 21), ("data", 64),
              ("codeword", 72), ("corrected", 1), ("uncorrectable", 1), ("syndrome", 8),
              ("stale", 1)]
REQ_LAYOUT = [("we", 1), ("addr", 13), ("wdata", 72), ("tag", 21)]
STATUS_BITS = 64
LEVEL_BITS = 4
MAX_STATE = 4            # chan_state_e: idle .. halted
MAX_ERR_CODE = 6         # err_e: none .. CMD_ECC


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


def sat_inc(value):
    return min(value + 1, COUNTER_MAX)


def chan_addr(chan, offset):
    return chan * CHAN_PAGE + offset


def global_addr(offset):
    return GLOBAL_BASE + offset


def pool_addr(reg):
    return POOL_BASE + 8 * reg


def zero_status():
    return {name: 0 for name, _ in STATUS_LAYOUT}


class Config:
    def __init__(self, channels=8, nreg=512, slice_steps=16, fifo_depth=4, scrub_interval=64):
        self.channels = channels
        self.nreg = nreg
        self.slice_steps = slice_steps
        self.fifo_depth = fifo_depth
        self.scrub_interval = scrub_interval

    @classmethod
    def from_plusargs(cls):
        args = cocotb.plusargs
        return cls(int(args.get("channels", 8)), int(args.get("nreg", 512)),
                   int(args.get("slice", 16)), int(args.get("fifo_depth", 4)),
                   int(args.get("scrub_interval", 64)))


# ---------------------------------------------------------------------------
# Register-map model, from the specification
# ---------------------------------------------------------------------------
class RegMap:
    """The block's register state as software sees it, in bus order."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.reset()

    def reset(self):
        chans = self.cfg.channels
        self.cmd_lo = [None] * chans       # reset value not given by the specification
        self.cmd_hi = [None] * chans
        self.irq_status = [0] * chans
        self.irq_enable = [IRQ_ERROR] * chans
        self.retired = [0] * chans
        self.lock = [0] * chans
        self.rd_window = [(0, self.cfg.nreg - 1)] * chans
        self.wr_window = [(0, self.cfg.nreg - 1)] * chans
        self.scrub_enable = 1
        self.ecc_corr = 0
        self.ecc_uncorr = 0
        self.ecc_last = 0
        self.fix_writeback = 0
        self.fix_drop = 0
        self.tmr_mismatch = 0
        self.fifo_corr = 0
        self.gs_parity = 0
        self.acc_corr = 0
        self.acc_uncorr = 0
        self.fault_status = 0
        self.fault_enable = FAULT_UNCORR

    def params(self):
        cfg = self.cfg
        return (cfg.channels | cfg.nreg << 8 | VLEN << 24 | cfg.slice_steps << 32
                | cfg.fifo_depth << 40 | cfg.scrub_interval << 48)

    def decode(self, adr, sel):
        """('err', cause) or ('chan', c, offset), ('glob', offset), ('pool', r)."""
        if sel != 0xFF:
            return ("err", "sel")
        if adr & 7:
            return ("err", "misaligned")
        if adr < GLOBAL_BASE:
            chan, offset = adr // CHAN_PAGE, adr % CHAN_PAGE
            if chan >= self.cfg.channels:
                return ("err", "channel")
            if offset not in CHAN_TYPE:
                return ("err", "channel offset")
            return ("chan", chan, offset)
        if adr < POOL_BASE:
            offset = adr - GLOBAL_BASE
            if offset not in GLOBAL_TYPE:
                return ("err", "global offset")
            return ("glob", offset)
        reg = (adr - POOL_BASE) // 8
        if reg >= self.cfg.nreg:
            return ("err", "pool register")
        return ("pool", reg)

    def regfile(self, inputs):
        """Every register's read value for the given neighbour inputs."""
        regs = {}
        for chan in range(self.cfg.channels):
            st = inputs["status"][chan]
            level = inputs["level"][chan]
            full = inputs["full"][chan]
            regs[("c", chan, CMD_LO)] = self.cmd_lo[chan]
            regs[("c", chan, CMD_HI)] = self.cmd_hi[chan]
            regs[("c", chan, STATUS)] = (st["state"] | st["err_code"] << 4 | st["flags"] << 8
                                         | level << 12 | full << 16 | st["tag"] << 24
                                         | st["next_step"] << 32 | st["written"] << 48)
            regs[("c", chan, ERR_DETAIL)] = (st["err_code"] | st["err_tag"] << 8
                                             | st["err_written"] << 16)
            regs[("c", chan, IRQ_STATUS)] = self.irq_status[chan]
            regs[("c", chan, IRQ_ENABLE)] = self.irq_enable[chan]
            regs[("c", chan, CONTROL)] = 0
            base, limit = self.rd_window[chan]
            regs[("c", chan, RD_WINDOW)] = base | limit << 32
            base, limit = self.wr_window[chan]
            regs[("c", chan, WR_WINDOW)] = base | limit << 32
            regs[("c", chan, LOCK)] = self.lock[chan]
            regs[("c", chan, RETIRED)] = self.retired[chan]
        scrub = inputs["scrub"]
        regs[("g", G_ID)] = ID_VALUE
        regs[("g", G_PARAMS)] = self.params()
        regs[("g", G_SCRUB_CTRL)] = self.scrub_enable
        regs[("g", G_SCRUB_STATUS)] = scrub["addr"] | scrub["sweeps"] << 32
        regs[("g", G_SCRUB_ERR)] = (scrub["uncorr"] | scrub["last_addr"] << 32
                                    | scrub["last_syndrome"] << 48)
        regs[("g", G_ECC_CORR)] = self.ecc_corr
        regs[("g", G_ECC_UNCORR)] = self.ecc_uncorr
        regs[("g", G_ECC_LAST)] = self.ecc_last
        regs[("g", G_FIX_STATUS)] = self.fix_writeback | self.fix_drop << 32
        regs[("g", G_TMR_MISMATCH)] = self.tmr_mismatch
        regs[("g", G_FAULT_STATUS)] = self.fault_status
        regs[("g", G_FAULT_ENABLE)] = self.fault_enable
        regs[("g", G_INIT_STATUS)] = inputs["init_done"]
        regs[("g", G_FIFO_CORR)] = self.fifo_corr
        regs[("g", G_GS_PARITY)] = self.gs_parity
        regs[("g", G_DATA_ECC)] = self.acc_corr | self.acc_uncorr << 32
        irq = 0
        for chan in range(self.cfg.channels):
            if self.irq_status[chan] & self.irq_enable[chan]:
                irq |= 1 << chan
        regs["irq"] = irq
        regs["irq_fault"] = int(bool(self.fault_status & self.fault_enable))
        regs["scrub_enable"] = self.scrub_enable
        return regs

    def write(self, where, data, inputs):
        """Apply a bus write; returns ('ack'|'err', expected side effects)."""
        effects = []
        if where[0] == "chan":
            _, chan, offset = where
            kind = CHAN_TYPE[offset]
            if kind == "RO":
                return "err", effects
            if offset in (RD_WINDOW, WR_WINDOW) and self.lock[chan]:
                return "err", effects
            if offset == CMD_HI and inputs["full"][chan]:
                return "err", effects
            if offset == CMD_LO:
                self.cmd_lo[chan] = data
            elif offset == CMD_HI:
                effects.append(("push", chan, data, self.cmd_lo[chan]))
                self.cmd_hi[chan] = data
            elif offset == IRQ_STATUS:
                self.irq_status[chan] &= ~data & 7
            elif offset == IRQ_ENABLE:
                self.irq_enable[chan] = data & 7
            elif offset == CONTROL:
                for bit, name in ((CTRL_RESUME, "resume"), (CTRL_FLUSH, "flush"),
                                  (CTRL_CLEAR_FLAGS, "clear_flags")):
                    if data & bit:
                        effects.append((name, chan))
            elif offset in (RD_WINDOW, WR_WINDOW):
                window = (data & REG_MASK, (data >> 32) & REG_MASK)
                if offset == RD_WINDOW:
                    self.rd_window[chan] = window
                else:
                    self.wr_window[chan] = window
                effects.append(("window", chan, int(offset == WR_WINDOW), window[0], window[1]))
            elif offset == LOCK:
                if data & 1:
                    effects.append(("lock", chan, bool(self.lock[chan])))
                    self.lock[chan] = 1
            return "ack", effects
        _, offset = where
        kind = GLOBAL_TYPE[offset]
        if kind == "RO":
            return "err", effects
        if offset == G_SCRUB_CTRL:
            self.scrub_enable = data & 1
        elif offset == G_FAULT_STATUS:
            self.fault_status &= ~data & 7
        elif offset == G_FAULT_ENABLE:
            self.fault_enable = data & 7
        return "ack", effects

    # Events from the neighbours, one cycle's worth each.
    def chan_event(self, kind, chan):
        if kind == "done":
            self.irq_status[chan] |= IRQ_DONE
            self.retired[chan] = sat_inc(self.retired[chan])
        elif kind == "error":
            self.irq_status[chan] |= IRQ_ERROR
            self.retired[chan] = sat_inc(self.retired[chan])
        elif kind == "flag":
            self.irq_status[chan] |= IRQ_FLAG

    def pool_response(self, rsp):
        if not rsp["valid"] or not (rsp["corrected"] or rsp["uncorrectable"]):
            return
        if rsp["uncorrectable"]:
            self.ecc_uncorr = sat_inc(self.ecc_uncorr)
            self.fault_status |= FAULT_UNCORR
        else:
            self.ecc_corr = sat_inc(self.ecc_corr)
        self.ecc_last = (rsp["addr"] | rsp["syndrome"] << 16 | rsp["src"] << 24
                         | rsp["uncorrectable"] << 28 | 1 << 31)

    def fix_event(self, writeback, drop):
        if writeback:
            self.fix_writeback = sat_inc(self.fix_writeback)
        if drop:
            self.fix_drop = sat_inc(self.fix_drop)
            self.fault_status |= FAULT_FIX_DROP

    def tmr_event(self):
        self.tmr_mismatch = sat_inc(self.tmr_mismatch)
        self.fault_status |= FAULT_TMR

    def data_event(self, parity, corr, uncorr):
        """Protected data stores: counted only, no fault IRQ bit (the
        command's abort reports through the channel's ERROR IRQ)."""
        if parity:
            self.gs_parity = sat_inc(self.gs_parity)
        if corr:
            self.acc_corr = sat_inc(self.acc_corr)
        if uncorr:
            self.acc_uncorr = sat_inc(self.acc_uncorr)

    def fifo_corrected(self, reports):
        """`reports` FIFOs each reported one corrected entry this cycle."""
        self.fifo_corr = min(self.fifo_corr + reports, COUNTER_MAX)


# ---------------------------------------------------------------------------
# Bench: bus master, neighbours, per-cycle scoreboard
# ---------------------------------------------------------------------------
class BusReq:
    def __init__(self, we, adr, dat=0, sel=0xFF, gap=0):
        self.we = int(bool(we))
        self.adr = adr & 0xFFFF
        self.dat = dat & WORD_MASK
        self.sel = sel & 0xFF
        self.gap = gap
        self.accept = None
        self.cls = None          # 'reg' | 'decode' | 'window'
        self.exp_kind = None
        self.exp_values = None   # read candidates; None entries mean unknown
        self.win = None
        self.kind = None         # observed 'ack' | 'err' | 'dropped' | 'reset'
        self.rdata = None
        self.resp_cycle = None
        self.done = Event()

    def __repr__(self):
        what = f"write 0x{self.dat:x}" if self.we else "read"
        return f"{what} @0x{self.adr:04x} sel 0x{self.sel:02x} (accepted {self.accept})"


class CycDrop:
    """Lower CYC for some cycles; with wait_empty, only once nothing is outstanding."""

    def __init__(self, cycles, wait_empty=False):
        self.cycles = cycles
        self.wait_empty = wait_empty


class WinAccess:
    def __init__(self, req, reg, cycle):
        self.req = req
        self.reg = reg
        self.we = req.we
        self.data = req.dat
        self.accept = cycle
        self.granted = None
        self.hit = None          # first waiting cycle whose range check hit
        self.block = None        # grants after this cycle are refused
        self.covered_at_accept = False
        self.dropped = None
        self.responded = None
        self.idle_free = 0
        self.expect = None       # read: (kind, data) from the pool at the grant

    def complete_cycle(self):
        return self.granted + (1 if self.we else READ_LATENCY)


OUT_SIGNALS = ("wb_cyc_i", "wb_stb_i", "wb_we_i", "wb_adr_i", "wb_dat_i", "wb_sel_i", "wb_dat_o",
               "wb_ack_o", "wb_err_o", "wb_stall_o", "fe_fifo_push_o", "fe_fifo_cmd_o",
               "fe_sched_resume_o", "fe_sched_flush_o", "fe_sched_clear_flags_o",
               "fe_chk_win_we_o", "fe_chk_win_chan_o", "fe_chk_win_sel_o", "fe_chk_win_base_o",
               "fe_chk_win_limit_o", "fe_chk_lock_set_o", "fe_chk_query_addr_o",
               "chk_fe_query_hit_o", "fe_arb_valid_o", "fe_arb_req_o", "arb_fe_grant_o",
               "fe_scrub_enable_o", "irq_o", "irq_fault_o", "store_fe_busy_i")


class Bench:
    def __init__(self, dut, seed, drive_bus=True):
        self.dut = dut
        self.cfg = Config.from_plusargs()
        assert len(dut.irq_o) == self.cfg.channels, "plusargs disagree with the build"
        # +seed_offset=N reruns every test on other seeds; the suite uses 0.
        self.rng = random.Random(seed + 1000 * int(cocotb.plusargs.get("seed_offset", 0)))
        self.drive_bus = drive_bus
        # The FIFOs' correction reports: a port of the test wrapper, or, with a
        # wrapper that does not pass it through, the front end's own input,
        # which nothing else drives.
        self.corrected_port = ("fifo_fe_corrected_i" if hasattr(dut, "fifo_fe_corrected_i")
                               else "u_dut.fifo_fe_corrected_i")
        self.model = RegMap(self.cfg)
        self.cycle = 0
        self.errors = []
        self.in_reset = True
        self.settle = 0
        self.cache = {}
        self.stats = {}
        # Bus master
        self.queue = deque()
        self.present = None
        self.drop_left = 0
        self.outstanding = deque()
        self.bus_next = (0, 0, 0, 0, 0, 0xFF)
        # Scoreboard state
        self.snaps = {}
        self.bus_written = {}
        self.wins = []
        self.pulse_expect = []
        self.cur_push = None
        # Neighbours
        self.reset_neighbours()
        self.port_free = lambda cycle: True
        self.pool = {}
        self.monitor_hooks = []
        # Requests presented on the bus while rst_ni is low (specification:
        # STALL is high in reset, so none is accepted).
        self.reset_bus_noise = False

    # -- neighbours ---------------------------------------------------------------
    def reset_neighbours(self):
        chans, nreg = self.cfg.channels, self.cfg.nreg
        self.fifo = [[] for _ in range(chans)]
        self.fifo_force = None
        self.pops = []
        self.status = [zero_status() for _ in range(chans)]
        self.chk_rd = [(0, nreg - 1)] * chans
        self.chk_wr = [(0, nreg - 1)] * chans
        self.chk_lock = [0] * chans
        self.ranges = [None] * TB_RANGES
        self.cur_ranges = [None] * TB_RANGES
        self.range_events = []   # (cycle, index, head_tail) applied when driven
        self.scrub = {"addr": 0, "sweeps": 0, "uncorr": 0, "last_addr": 0, "last_syndrome": 0}
        self.init_done = 0
        self.next_events = []
        self.cur_events = []
        self.next_fix = [0, 0]
        self.cur_fix = [0, 0]
        self.tmr_cycles = 0
        self.cur_tmr = 0
        self.next_corr = []
        self.cur_corr = 0
        self.next_data = []
        self.cur_data = (0, 0, 0)
        self.bus_rsp = {}
        self.injects = deque()
        self.cur_rsp = {"valid": 0}
        self.cur_port_free = False

    def fifo_inputs(self):
        """FIFO level and full as driven: the FIFO model's, or a forced pair."""
        if self.fifo_force is not None:
            return [level for level, _ in self.fifo_force], [full for _, full in self.fifo_force]
        levels = [len(entries) for entries in self.fifo]
        return levels, [int(level >= self.cfg.fifo_depth) for level in levels]

    def inputs(self):
        levels, fulls = self.fifo_inputs()
        return {"status": [dict(st) for st in self.status], "level": levels, "full": fulls,
                "scrub": dict(self.scrub), "init_done": self.init_done}

    def count(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    def fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        self.errors.append(text)
        self.dut._log.error(text)

    def raise_if_failed(self):
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors; first: " + "; ".join(self.errors[:4]))

    def _set(self, name, value):
        if self.cache.get(name) != value:
            handle = self.dut
            for part in name.split("."):
                handle = getattr(handle, part)
            handle.value = value
            self.cache[name] = value

    # -- start, reset ---------------------------------------------------------------
    async def start(self, init_cycles=None):
        dut = self.dut
        # Reset and clock low from time zero, before any edge: the flops start
        # from random values and the asynchronous reset must clear them first.
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        self.cache["rst_ni"] = 0
        self._drive_idle()
        await Timer(CLOCK_NS, unit="ns")
        Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self._run())
        await self.reset(init_cycles=init_cycles)

    async def reset(self, cycles=3, init_cycles=None):
        """Assert rst_ni mid-cycle (asynchronously), release it mid-cycle."""
        await Timer(CLOCK_NS * 3 // 10, unit="ns")
        self.in_reset = True
        self.dut.rst_ni.value = 0
        self.cache["rst_ni"] = 0
        for req in self.outstanding:
            req.kind = "reset"
            req.done.set()
        self.outstanding.clear()
        if self.present is not None:
            self.present.kind = "reset"
            self.present.done.set()
            self.present = None
        for item in self.queue:
            if isinstance(item, BusReq):
                item.kind = "reset"
                item.done.set()
        self.queue.clear()
        self.drop_left = 0
        self.bus_next = (0, 0, 0, 0, 0, 0xFF)
        self.wins = []
        self.pulse_expect = []
        self.snaps = {}
        self.bus_written = {}
        self.reset_neighbours()
        self.model.reset()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await Timer(CLOCK_NS * 4 // 10, unit="ns")
        # The master lets go of the bus as reset ends.
        if self.drive_bus:
            self._set("wb_cyc_i", 0)
            self._set("wb_stb_i", 0)
        self.dut.rst_ni.value = 1
        self.cache["rst_ni"] = 1
        await RisingEdge(self.dut.clk_i)
        self.in_reset = False
        if init_cycles is None:
            init_cycles = self.cfg.nreg
        cocotb.start_soon(self._zeroize(init_cycles))

    async def _zeroize(self, cycles):
        """The pool's init sequencer: INIT_STATUS.DONE rises NREG cycles after reset."""
        start = self.cycle
        while self.cycle < start + cycles:
            await RisingEdge(self.dut.clk_i)
            if self.in_reset:
                return
        self.init_done = 1

    async def wait_init(self):
        await self.wait_until(lambda: self.init_done == 1, 4 * self.cfg.nreg + 50, "init_done")
        await self.cycles(3)

    # -- test utilities ---------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)
        self.raise_if_failed()

    async def wait_until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"timed out waiting for {what}")

    async def guarded(self, coro, max_cycles):
        """Run a test body under a cycle watchdog."""
        try:
            await with_timeout(coro, max_cycles * CLOCK_NS, "ns")
        except SimTimeoutError:
            self.raise_if_failed()
            raise AssertionError(f"watchdog: the test did not finish in {max_cycles} cycles")
        self.raise_if_failed()

    def submit(self, we, adr, dat=0, sel=0xFF, gap=0):
        req = BusReq(we, adr, dat, sel, gap)
        self.queue.append(req)
        return req

    def submit_drop(self, cycles, wait_empty=False):
        self.queue.append(CycDrop(cycles, wait_empty))

    async def complete(self, req):
        await req.done.wait()
        await NextTimeStep()
        self.raise_if_failed()
        return req

    async def read(self, adr, sel=0xFF):
        return await self.complete(self.submit(False, adr, 0, sel))

    async def write(self, adr, dat, sel=0xFF):
        return await self.complete(self.submit(True, adr, dat, sel))

    async def drain(self, limit=5000):
        await self.wait_until(lambda: not self.queue and self.present is None
                              and not self.outstanding and self.drop_left == 0, limit,
                              "the bus to drain")
        await self.cycles(1)

    def drop_now(self, cycles):
        """Lower CYC from the next cycle on, whatever is queued or outstanding."""
        self.drop_left = cycles

    async def race_write(self, adr, data, fire, shift):
        """A write whose accept cycle is `shift` cycles after the cycle `fire`
        drives its neighbour event (shift -1: the event comes a cycle later)."""
        req = self.submit(True, adr, data, gap=3)
        fired = []

        def hook(cycle, sig):
            if fired:
                return
            if shift >= 0 and self.present is None and self.queue and self.queue[0] is req \
                    and req.gap == shift:
                fire()
                fired.append(cycle + 1)
            if shift < 0 and req.accept == cycle:
                fire()
                fired.append(cycle + 1)

        self.monitor_hooks.append(hook)
        await self.complete(req)
        await self.cycles(2)
        self.monitor_hooks.remove(hook)
        assert fired and fired[0] == req.accept - shift, "bench: race timing"
        return req

    async def dump_and_check(self):
        """Read every register of every page back to back; the scoreboard checks them."""
        reqs = []
        for chan in range(self.cfg.channels):
            for offset in CHAN_TYPE:
                reqs.append(self.submit(False, chan_addr(chan, offset)))
        for offset in GLOBAL_TYPE:
            reqs.append(self.submit(False, global_addr(offset)))
        for req in reqs:
            await self.complete(req)
            if req.kind != "ack":
                self.fail(f"dump read {req}: {req.kind}")
        self.raise_if_failed()
        return reqs

    def inject_response(self, src, addr, corrected=0, uncorrectable=0, syndrome=0, data=0,
                        stale=0):
        assert src != SRC_BUS, "bus responses come from the bench's own pool model"
        self.injects.append({"valid": 1, "src": src, "addr": addr & REG_MASK,
                             "tag": self.rng.getrandbits(21), "data": data & WORD_MASK,
                             "codeword": hsiao.encode(data), "corrected": corrected,
                             "uncorrectable": uncorrectable, "syndrome": syndrome,
                             "stale": stale})

    def event(self, kind, chan):
        self.next_events.append((kind, chan))

    def fix_pulse(self, writeback=0, drop=0):
        self.next_fix = [writeback, drop]

    def tmr_burst(self, cycles):
        self.tmr_cycles = cycles

    def fifo_reports(self, vectors):
        """Drive fifo_fe_corrected_i with these vectors, one per cycle from the next."""
        self.next_corr.extend(vectors)

    def data_pulses(self, vectors):
        """Drive (gs_fe_parity_err_i, dp_fe_acc_corr_i, dp_fe_acc_uncorr_i)
        with these triples, one per cycle from the next."""
        self.next_data.extend(vectors)

    def pop(self, chan):
        self.pops.append(chan)

    def set_range(self, index, head_tail):
        self.ranges[index] = head_tail

    def set_range_at(self, cycle, index, head_tail):
        """Drive an active range from the given cycle on (cycle-exact)."""
        self.range_events.append((cycle, index, head_tail))

    def covered(self, reg):
        """Some range driven this cycle holds register `reg`."""
        return any(rng is not None and rng[0] <= reg <= rng[1] for rng in self.cur_ranges)

    # -- the cycle loop -------------------------------------------------------------
    def _drive_idle(self):
        for name, value in (("wb_cyc_i", 0), ("wb_stb_i", 0), ("wb_we_i", 0), ("wb_adr_i", 0),
                            ("wb_dat_i", 0), ("wb_sel_i", 0xFF)):
            if self.drive_bus:
                self._set(name, value)
        self._set("tb_port_free_i", 0)
        self._set("sched_fe_done_i", 0)
        self._set("sched_fe_error_i", 0)
        self._set("sched_fe_flag_i", 0)
        self._set("fix_fe_writeback_i", 0)
        self._set("fix_fe_drop_i", 0)
        self._set("tmr_fe_mismatch_i", 0)
        self._set(self.corrected_port, 0)
        self._set("init_done_i", 0)
        self._set("pool_fe_rsp_i", 0)
        self._set("tb_range_valid_i", 0)
        self._set("tb_range_head_flat_i", 0)
        self._set("tb_range_tail_flat_i", 0)
        self._set("fifo_fe_full_i", 0)
        self._set("fifo_fe_level_flat_i", 0)
        self._set("sched_fe_status_flat_i", 0)
        self._set("chk_fe_lock_i", 0)
        for name in ("chk_fe_rd_base_flat_i", "chk_fe_wr_base_flat_i"):
            self._set(name, 0)
        limits = 0
        for chan in range(self.cfg.channels):
            limits |= (self.cfg.nreg - 1) << (13 * chan)
        self._set("chk_fe_rd_limit_flat_i", limits)
        self._set("chk_fe_wr_limit_flat_i", limits)
        for name in ("scrub_fe_addr_i", "scrub_fe_sweeps_i", "scrub_fe_uncorr_count_i",
                     "scrub_fe_last_addr_i", "scrub_fe_last_syndrome_i"):
            self._set(name, 0)
        for name in ("gs_fe_parity_err_i", "dp_fe_acc_corr_i", "dp_fe_acc_uncorr_i"):
            self._set(name, 0)
        self._set("store_fe_busy_i", 0)

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if self.in_reset:
                self._drive_idle()
                await self._check_in_reset()
                continue
            self._drive()
            self.snaps[self.cycle] = self.model.regfile(self.inputs())
            self.snaps.pop(self.cycle - 3, None)
            await ReadOnly()
            try:
                self._sample()
            except Exception as exc:  # a bench bug must not pass silently
                self.fail(f"bench exception {exc!r}")
                raise
            self._advance_master()

    async def _check_in_reset(self):
        """While rst_ni is low: STALL high, no response, whatever the bus does."""
        dut = self.dut
        asserted = self.cache.get("rst_ni") == 0
        if asserted and self.reset_bus_noise and self.drive_bus:
            rng = self.rng
            self._set("wb_cyc_i", 1)
            self._set("wb_stb_i", 1)
            self._set("wb_we_i", rng.getrandbits(1))
            self._set("wb_adr_i", rng.choice((pool_addr(rng.randrange(self.cfg.nreg)),
                                              chan_addr(0, CMD_HI), global_addr(G_ID),
                                              rng.getrandbits(16))))
            self._set("wb_dat_i", rng.getrandbits(64))
            self._set("wb_sel_i", 0xFF)
            self.count("requests presented in reset")
        await ReadOnly()
        if not asserted or self.cache.get("rst_ni") != 0:
            return
        if int(dut.wb_stall_o.value) != 1:
            self.fail("STALL low while rst_ni is low")
        if int(dut.wb_ack_o.value) or int(dut.wb_err_o.value):
            self.fail("ACK or ERR while rst_ni is low")

    def _drive(self):
        now = self.cycle
        cfg = self.cfg
        rng = self.rng
        # Bus
        if self.drive_bus:
            cyc, stb, we, adr, dat, sel = self.bus_next
            self._set("wb_cyc_i", cyc)
            self._set("wb_stb_i", stb)
            self._set("wb_we_i", we)
            self._set("wb_adr_i", adr)
            self._set("wb_dat_i", dat)
            self._set("wb_sel_i", sel)
        # FIFOs
        level = 0
        full = 0
        levels, fulls = self.fifo_inputs()
        for chan in range(cfg.channels):
            level |= levels[chan] << (LEVEL_BITS * chan)
            full |= fulls[chan] << chan
        self._set("fifo_fe_level_flat_i", level)
        self._set("fifo_fe_full_i", full)
        # Scheduler status and events
        status = 0
        for chan in range(cfg.channels):
            status |= pack(self.status[chan], STATUS_LAYOUT) << (STATUS_BITS * chan)
        self._set("sched_fe_status_flat_i", status)
        # One pulse per line a cycle, and a channel retires at most one command
        # a cycle: a second event of the kind, or done beside error, waits.
        vectors = {"done": 0, "error": 0, "flag": 0}
        self.cur_events, pending, self.next_events = [], self.next_events, []
        for kind, chan in pending:
            retire = (vectors["done"] | vectors["error"]) >> chan & 1
            if vectors[kind] >> chan & 1 or (kind != "flag" and retire):
                self.next_events.append((kind, chan))
                continue
            vectors[kind] |= 1 << chan
            self.cur_events.append((kind, chan))
        self._set("sched_fe_done_i", vectors["done"])
        self._set("sched_fe_error_i", vectors["error"])
        self._set("sched_fe_flag_i", vectors["flag"])
        # Checker windows and locks
        flats = {"rd_base": 0, "rd_limit": 0, "wr_base": 0, "wr_limit": 0}
        lock = 0
        for chan in range(cfg.channels):
            flats["rd_base"] |= self.chk_rd[chan][0] << (13 * chan)
            flats["rd_limit"] |= self.chk_rd[chan][1] << (13 * chan)
            flats["wr_base"] |= self.chk_wr[chan][0] << (13 * chan)
            flats["wr_limit"] |= self.chk_wr[chan][1] << (13 * chan)
            lock |= self.chk_lock[chan] << chan
        self._set("chk_fe_rd_base_flat_i", flats["rd_base"])
        self._set("chk_fe_rd_limit_flat_i", flats["rd_limit"])
        self._set("chk_fe_wr_base_flat_i", flats["wr_base"])
        self._set("chk_fe_wr_limit_flat_i", flats["wr_limit"])
        self._set("chk_fe_lock_i", lock)
        for event in [item for item in self.range_events if item[0] <= now]:
            self.range_events.remove(event)
            self.ranges[event[1]] = event[2]
        self.cur_ranges = list(self.ranges)
        valid = heads = tails = 0
        for index, head_tail in enumerate(self.ranges):
            if head_tail is not None:
                valid |= 1 << index
                heads |= head_tail[0] << (13 * index)
                tails |= head_tail[1] << (13 * index)
        self._set("tb_range_valid_i", valid)
        self._set("tb_range_head_flat_i", heads)
        self._set("tb_range_tail_flat_i", tails)
        # Pool port and responses
        self.cur_port_free = bool(self.init_done) and bool(self.port_free(now))
        self._set("tb_port_free_i", int(self.cur_port_free))
        rsp = self.bus_rsp.pop(now, None)
        if rsp is None and self.injects:
            rsp = self.injects.popleft()
        if rsp is None:
            # No response: every other field is noise the front end must ignore.
            rsp = {name: rng.getrandbits(width) for name, width in RSP_LAYOUT}
            rsp["valid"] = 0
        self.cur_rsp = rsp
        self._set("pool_fe_rsp_i", pack(rsp, RSP_LAYOUT))
        # Global page sources
        self._set("scrub_fe_addr_i", self.scrub["addr"])
        self._set("scrub_fe_sweeps_i", self.scrub["sweeps"])
        self._set("scrub_fe_uncorr_count_i", self.scrub["uncorr"])
        self._set("scrub_fe_last_addr_i", self.scrub["last_addr"])
        self._set("scrub_fe_last_syndrome_i", self.scrub["last_syndrome"])
        self.cur_fix, self.next_fix = self.next_fix, [0, 0]
        self._set("fix_fe_writeback_i", self.cur_fix[0])
        self._set("fix_fe_drop_i", self.cur_fix[1])
        self.cur_tmr = int(self.tmr_cycles > 0)
        if self.tmr_cycles:
            self.tmr_cycles -= 1
        self._set("tmr_fe_mismatch_i", self.cur_tmr)
        self.cur_corr = self.next_corr.pop(0) if self.next_corr else 0
        self._set(self.corrected_port, self.cur_corr)
        self.cur_data = self.next_data.pop(0) if self.next_data else (0, 0, 0)
        self._set("gs_fe_parity_err_i", self.cur_data[0])
        self._set("dp_fe_acc_corr_i", self.cur_data[1])
        self._set("dp_fe_acc_uncorr_i", self.cur_data[2])
        self._set("init_done_i", self.init_done)

    def _sample(self):
        now = self.cycle
        dut = self.dut
        sig = {name: int(getattr(dut, name).value) for name in OUT_SIGNALS}
        if self.settle:
            self.settle -= 1
        cyc, stb, stall = sig["wb_cyc_i"], sig["wb_stb_i"], sig["wb_stall_o"]
        ack, err = sig["wb_ack_o"], sig["wb_err_o"]
        # 1. CYC low drops every outstanding request.
        if not cyc and self.outstanding:
            for req in self.outstanding:
                req.kind = "dropped"
                if req.win is not None:
                    req.win.dropped = now
                req.done.set()
            self.count("dropped", len(self.outstanding))
            self.outstanding.clear()
        # 2. Response.
        responded = None
        if ack or err:
            if ack and err:
                self.fail("ACK and ERR together")
            if not cyc:
                self.fail("a response while CYC is low (a dropped response must not appear)")
            else:
                responded = self._on_response(now, "ack" if ack else "err", sig["wb_dat_o"])
        # 3. STALL.
        self._check_stall(now, stall, responded, sig["store_fe_busy_i"])
        # 4. Pool window access: query, request, grant.
        self._track_window(now, sig)
        # 5. Acceptance.
        self.cur_push = None
        if cyc and stb and not stall:
            self._accept(now, sig)
        # 6. Side-effect pulses.
        self._check_pulses(now, sig)
        # 7. Overdue responses.
        for req in self.outstanding:
            if req.cls in ("reg", "decode") and now > req.accept + 1:
                self.fail(f"{req}: no response in the cycle after acceptance")
                req.accept = now      # report once
        for win in self.wins:
            if win.responded is not None or win.dropped is not None:
                continue
            if win.granted is not None and now > win.complete_cycle():
                self.fail(f"window access {win.req}: no response {now - win.granted} cycles "
                          "after its grant")
                win.granted = now
            if win.hit is not None and win.granted is None and now > win.hit + HIT_SLACK:
                self.fail(f"window write {win.req}: no ERR {now - win.hit} cycles after the hit")
                win.hit = now
        # 8. Interrupt and enable outputs: the registers' value now or a cycle ago.
        snap_now = self.snaps[now]
        snap_prev = self.snaps.get(now - 1, snap_now)
        if self.settle == 0:
            irq = sig["irq_o"]
            for chan in range(self.cfg.channels):
                bit = irq >> chan & 1
                if bit != snap_now["irq"] >> chan & 1 and bit != snap_prev["irq"] >> chan & 1:
                    self.fail(f"irq_o[{chan}] = {bit}, expected {snap_now['irq'] >> chan & 1}")
            if sig["irq_fault_o"] not in (snap_now["irq_fault"], snap_prev["irq_fault"]):
                self.fail(f"irq_fault_o = {sig['irq_fault_o']}, expected {snap_now['irq_fault']}")
            scrub_enable = (snap_now["scrub_enable"], snap_prev["scrub_enable"])
            if sig["fe_scrub_enable_o"] not in scrub_enable:
                self.fail(f"fe_scrub_enable_o = {sig['fe_scrub_enable_o']}, expected "
                          f"{snap_now['scrub_enable']}")
        # 9. Model updates from this cycle's events (after the bus write: set wins).
        for kind, chan in self.cur_events:
            self.model.chan_event(kind, chan)
        self.model.pool_response(self.cur_rsp)
        self.model.fix_event(*self.cur_fix)
        if self.cur_tmr:
            self.model.tmr_event()
        self.model.fifo_corrected(bin(self.cur_corr).count("1"))
        self.model.data_event(*self.cur_data)
        # 10. Neighbour updates, visible next cycle.
        if sig["fe_fifo_push_o"]:
            for chan in range(self.cfg.channels):
                if sig["fe_fifo_push_o"] >> chan & 1 and len(self.fifo[chan]) < self.cfg.fifo_depth:
                    self.fifo[chan].append(sig["fe_fifo_cmd_o"])
        for chan in self.pops:
            if self.fifo[chan]:
                self.fifo[chan].pop(0)
        self.pops = []
        if sig["fe_chk_win_we_o"]:
            chan = sig["fe_chk_win_chan_o"]
            window = (sig["fe_chk_win_base_o"], sig["fe_chk_win_limit_o"])
            if chan < self.cfg.channels:
                if sig["fe_chk_win_sel_o"]:
                    self.chk_wr[chan] = window
                else:
                    self.chk_rd[chan] = window
        for chan in range(self.cfg.channels):
            if sig["fe_chk_lock_set_o"] >> chan & 1:
                self.chk_lock[chan] = 1
        for hook in self.monitor_hooks:
            hook(now, sig)

    def _on_response(self, now, kind, rdata):
        if not self.outstanding:
            self.fail(f"{kind.upper()} with no request outstanding")
            return None
        req = self.outstanding.popleft()
        req.kind, req.rdata, req.resp_cycle = kind, rdata, now
        if req.cls in ("reg", "decode"):
            if now != req.accept + 1:
                self.fail(f"{req}: response {now - req.accept} cycles after acceptance, expected 1")
            if kind != req.exp_kind:
                self.fail(f"{req}: {kind.upper()}, expected {req.exp_kind.upper()}")
            elif not req.we and kind == "ack":
                known = [value for value in req.exp_values if value is not None]
                if known and rdata not in known:
                    self.fail(f"{req}: read 0x{rdata:x}, expected 0x{known[0]:x}")
        else:
            win = req.win
            win.responded = now
            if win.we:
                if win.hit is not None:
                    if kind != "err":
                        self.fail(f"{req}: window write inside an active range answered "
                                  f"{kind.upper()}, expected ERR")
                    if win.granted is not None:
                        self.fail(f"{req}: window write refused after reaching the port")
                elif win.granted is None and kind == "err" and win.covered_at_accept:
                    # The range held the register only in the accept cycle: a
                    # check made in that cycle may refuse the write.
                    self.count("window_write_refused_at_accept")
                elif win.granted is None:
                    self.fail(f"{req}: {kind.upper()} of a window write never granted")
                else:
                    if kind != "ack":
                        self.fail(f"{req}: granted window write answered ERR")
                    if now != win.granted + 1:
                        self.fail(f"{req}: write ACK {now - win.granted} cycles after the grant, "
                                  "expected 1")
            else:
                if win.granted is None:
                    self.fail(f"{req}: {kind.upper()} of a window read never granted")
                else:
                    exp_kind, exp_data = win.expect
                    if now != win.granted + READ_LATENCY:
                        self.fail(f"{req}: read response {now - win.granted} cycles after the "
                                  f"grant, expected {READ_LATENCY}")
                    if kind != exp_kind:
                        self.fail(f"{req}: window read {kind.upper()}, expected "
                                  f"{exp_kind.upper()}")
                    elif kind == "ack" and rdata != exp_data:
                        self.fail(f"{req}: window read 0x{rdata:x}, expected 0x{exp_data:x}")
        self.count(f"{req.cls}_{kind}")
        req.done.set()
        return req

    def _check_stall(self, now, stall, responded, store_busy=0):
        # The command store's busy cycle stalls the bus on its own (the
        # specification's command store section).
        must = may = bool(store_busy)
        for win in self.wins:
            if win.accept >= now:
                continue
            if win.dropped is None and win.responded is None:
                must = True
            elif win.responded == now:
                may = True
            elif win.dropped is not None:
                end = win.dropped + 1 if win.granted is None else win.complete_cycle() + 1
                if now <= end:
                    may = True
        if must and not stall:
            self.fail("STALL low while a pool window access waits for its response")
        if stall and not (must or may):
            self.fail("STALL high with no pool window access pending")
        # Forget finished accesses.
        self.wins = [win for win in self.wins
                     if not ((win.responded is not None and win.responded < now - 1)
                             or (win.dropped is not None and win.dropped < now - 8))]

    def _live_win(self):
        for win in self.wins:
            if win.dropped is None and win.responded is None and win.granted is None:
                return win
        return None

    def _track_window(self, now, sig):
        win = self._live_win()
        valid = sig["fe_arb_valid_o"]
        req = unpack(sig["fe_arb_req_o"], REQ_LAYOUT) if valid else None
        if win is not None and win.accept < now:
            if win.we:
                if sig["fe_chk_query_addr_o"] != win.reg:
                    self.fail(f"{win.req}: query address {sig['fe_chk_query_addr_o']} while the "
                              f"write to register {win.reg} waits")
                if sig["chk_fe_query_hit_o"] != int(self.covered(win.reg)):
                    self.fail(f"{win.req}: query hit {sig['chk_fe_query_hit_o']} disagrees with "
                              f"the driven ranges {self.cur_ranges}")
                if sig["chk_fe_query_hit_o"] and win.hit is None:
                    win.hit = now
                    # A range that already held the register when the write
                    # was accepted was seen by the check of that cycle too.
                    held = now == win.accept + 1 and win.covered_at_accept
                    win.block = win.accept if held else now
                    self.count("window_write_hit")
            if valid:
                if req["we"] != win.we or req["addr"] != win.reg:
                    self.fail(f"{win.req}: port request we={req['we']} addr={req['addr']}")
                if win.block is not None and win.block < now:
                    self.fail(f"{win.req}: port request in cycle {now}, after the range check "
                              f"of cycle {win.block} hit")
                if win.we and req["wdata"] != hsiao.encode(win.data):
                    self.fail(f"{win.req}: port write codeword 0x{req['wdata']:x}, Hsiao "
                              f"encode gives 0x{hsiao.encode(win.data):x}")
            elif self.cur_port_free and win.hit is None:
                win.idle_free += 1
                if win.idle_free > IDLE_FREE_LIMIT:
                    self.fail(f"{win.req}: the port was free for {win.idle_free} cycles and no "
                              "request came")
                    win.idle_free = -(10 ** 6)
        elif valid:
            recent = any(w.dropped is not None and now <= w.dropped for w in self.wins)
            if not recent:
                self.fail("pool port request with no pool window access waiting")
        if sig["arb_fe_grant_o"]:
            if win is None or win.accept >= now:
                # The request is a flop, so it may be granted in the cycle CYC
                # drops; the grant is final (specification: Wishbone timing):
                # the access completes and its response is dropped.
                at_drop = [w for w in self.wins
                           if w.dropped == now and w.granted is None and w.accept < now]
                if not at_drop:
                    self.fail("pool port granted to the front end with no window access waiting")
                    return
                win = at_drop[0]
                self.count("window_granted_as_cyc_drops")
            if win.block is not None and win.block < now:
                self.fail(f"{win.req}: window write reached the port after the cycle its "
                          f"range check hit (hit {win.block}, grant {now})")
            elif win.hit is not None:
                # Granted in the very cycle its check first hit: the request
                # was decided by the cycle before, and the write lands before
                # the command's first pool access. It completes with ACK.
                win.hit = None
                win.block = None
                self.count("window_write_granted_in_hit_cycle")
            win.granted = now
            self.count("window_grant")
            if win.we:
                self.pool[win.reg] = req["wdata"]
            else:
                data, codeword, corrected, uncorrectable, syndrome = \
                    hsiao.decode(self.pool.get(win.reg, 0))
                win.expect = ("err" if uncorrectable else "ack", data)
                self.bus_rsp[now + READ_LATENCY] = {
                    "valid": 1, "src": SRC_BUS, "addr": win.reg,
                    "tag": self.rng.getrandbits(21), "data": data, "codeword": codeword,
                    "corrected": int(corrected), "uncorrectable": int(uncorrectable),
                    "syndrome": syndrome, "stale": 0}

    def _accept(self, now, sig):
        if self.drive_bus:
            req = self.present
            if req is None:
                self.fail("a request accepted that the master did not present")
                return
            seen = (sig["wb_we_i"], sig["wb_adr_i"], sig["wb_dat_i"], sig["wb_sel_i"])
            if seen != (req.we, req.adr, req.dat if req.we else seen[2], req.sel):
                self.fail(f"bench: bus signals {seen} differ from {req}")
            self.present = None
        else:
            req = BusReq(sig["wb_we_i"], sig["wb_adr_i"], sig["wb_dat_i"], sig["wb_sel_i"])
        req.accept = now
        where = self.model.decode(req.adr, req.sel)
        self.outstanding.append(req)
        if where[0] == "err":
            req.cls, req.exp_kind = "decode", "err"
            self.count(f"err_{where[1]}")
            return
        if where[0] == "pool":
            req.cls = "window"
            req.win = WinAccess(req, where[1], now)
            req.win.covered_at_accept = bool(req.we) and self.covered(where[1])
            self.wins.append(req.win)
            return
        req.cls = "reg"
        key = ("c", where[1], where[2]) if where[0] == "chan" else ("g", where[1])
        if not req.we:
            req.exp_kind = "ack"
            values = [self.snaps[now][key]]
            prev = self.snaps.get(now - 1)
            event_reg = (key[0] == "c" and key[2] in CHAN_EVENT_REGS) or \
                (key[0] == "g" and key[1] in GLOBAL_EVENT_REGS)
            if (event_reg and prev is not None and prev[key] != values[0]
                    and self.bus_written.get(key) != now - 1):
                values.append(prev[key])
                self.count("read_next_to_event")
            req.exp_values = values
            return
        req.exp_kind, effects = self.model.write(where, req.dat, self.inputs())
        if req.exp_kind == "ack":
            self.bus_written[key] = now
        else:
            self.count("err_write_refused")
        for effect in effects:
            if effect[0] == "push":
                _, chan, high, low = effect
                self.cur_push = (chan, high, low)
            elif effect[0] == "lock":
                self.pulse_expect.append({"kind": "lock", "chan": effect[1], "first": now,
                                          "last": now + PULSE_SLACK, "optional": effect[2]})
            elif effect[0] == "window":
                _, chan, sel, base, limit = effect
                self.pulse_expect.append({"kind": "window", "chan": chan,
                                          "fields": (sel, base, limit), "first": now,
                                          "last": now + PULSE_SLACK, "optional": False})
            else:
                self.pulse_expect.append({"kind": effect[0], "chan": effect[1], "first": now,
                                          "last": now + PULSE_SLACK, "optional": False})

    def _match_pulse(self, now, kind, chan, fields=None):
        for exp in self.pulse_expect:
            if (exp["kind"] == kind and exp["chan"] == chan and exp["first"] <= now <= exp["last"]
                    and exp.get("fields") == fields):
                self.pulse_expect.remove(exp)
                return True
        return False

    def _check_pulses(self, now, sig):
        push = sig["fe_fifo_push_o"]
        if self.cur_push is None:
            if push:
                self.fail(f"fe_fifo_push_o = 0x{push:x} with no accepted push")
        else:
            chan, high, low = self.cur_push
            if push != 1 << chan:
                self.fail(f"push to channel {chan}: fe_fifo_push_o = 0x{push:x} in the accept "
                          "cycle")
            else:
                cmd = sig["fe_fifo_cmd_o"]
                if cmd >> 64 != high or (low is not None and cmd & WORD_MASK != low):
                    exp_low = "?" if low is None else f"{low:016x}"
                    self.fail(f"push to channel {chan}: command 0x{cmd:032x}, expected "
                              f"0x{high:016x}{exp_low}")
            self.count("push")
        for kind, name in (("resume", "fe_sched_resume_o"), ("flush", "fe_sched_flush_o"),
                           ("clear_flags", "fe_sched_clear_flags_o"),
                           ("lock", "fe_chk_lock_set_o")):
            vector = sig[name]
            for chan in range(self.cfg.channels):
                if vector >> chan & 1 and not self._match_pulse(now, kind, chan):
                    self.fail(f"unexpected {name}[{chan}]")
            if vector >> self.cfg.channels:
                self.fail(f"{name} = 0x{vector:x} has bits past CHANNELS")
        if sig["fe_chk_win_we_o"]:
            chan = sig["fe_chk_win_chan_o"]
            fields = (sig["fe_chk_win_sel_o"], sig["fe_chk_win_base_o"], sig["fe_chk_win_limit_o"])
            if not self._match_pulse(now, "window", chan, fields):
                self.fail(f"unexpected window write: channel {chan}, sel/base/limit {fields}")
        for exp in list(self.pulse_expect):
            if now >= exp["last"]:
                self.pulse_expect.remove(exp)
                if not exp["optional"]:
                    self.fail(f"expected {exp['kind']} pulse on channel {exp['chan']} "
                              f"{exp.get('fields', '')} did not come by cycle {exp['last']}")

    def _advance_master(self):
        """Decide the bus signals of the next cycle."""
        if not self.drive_bus:
            return
        rng = self.rng
        noise = (rng.getrandbits(1), rng.getrandbits(16), rng.getrandbits(64), rng.getrandbits(8))
        if self.drop_left > 0:
            self.drop_left -= 1
            self.bus_next = (0, 0) + noise
            return
        if self.present is None and self.queue:
            item = self.queue[0]
            if isinstance(item, CycDrop):
                if not item.wait_empty or not self.outstanding:
                    self.queue.popleft()
                    self.drop_left = item.cycles - 1
                    self.bus_next = (0, 0) + noise
                    return
            elif item.gap > 0:
                item.gap -= 1
            else:
                self.present = self.queue.popleft()
        cyc = int(self.present is not None or bool(self.outstanding) or bool(self.queue))
        if self.present is not None:
            req = self.present
            self.bus_next = (1, 1, req.we, req.adr, req.dat if req.we else noise[2], req.sel)
        else:
            self.bus_next = (cyc, 0) + noise


def random_status(rng):
    status = {name: rng.getrandbits(width) for name, width in STATUS_LAYOUT}
    status["state"] = rng.randint(0, MAX_STATE)
    status["err_code"] = rng.randint(0, MAX_ERR_CODE)
    return status


def single_error_syndrome(rng):
    return hsiao.COLUMNS[rng.randrange(hsiao.CODE_BITS)]


def double_error_syndrome(rng):
    first, second = rng.sample(range(hsiao.CODE_BITS), 2)
    return hsiao.COLUMNS[first] ^ hsiao.COLUMNS[second]


async def started(dut, seed, init=True, **kwargs):
    bench = Bench(dut, seed, **kwargs)
    await bench.start()
    if init:
        await bench.wait_init()
    return bench


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
@cocotb.test()
async def test_reset_values(dut):
    """Every register's reset value on every channel page and the global page,
    INIT_STATUS before and after zeroize, outputs at reset; STALL high in reset
    while requests are presented."""
    bench = Bench(dut, 11)
    bench.reset_bus_noise = True
    await bench.start(init_cycles=bench.cfg.nreg)
    cfg = bench.cfg

    async def body():
        # Before zeroize ends: INIT_STATUS.DONE is 0, register accesses run.
        req = await bench.read(global_addr(G_INIT_STATUS))
        assert req.kind == "ack" and req.rdata == 0, f"INIT_STATUS before zeroize: {req.rdata}"
        assert int(dut.fe_scrub_enable_o.value) == 1, "SCRUB_CTRL.ENABLE resets to 1"
        assert int(dut.irq_o.value) == 0 and int(dut.irq_fault_o.value) == 0
        await bench.wait_init()
        reqs = await bench.dump_and_check()
        # The spec's reset values, restated here independently of the model.
        values = {(req.adr): req.rdata for req in reqs}
        for chan in range(cfg.channels):
            assert values[chan_addr(chan, IRQ_STATUS)] == 0
            assert values[chan_addr(chan, IRQ_ENABLE)] == IRQ_ERROR, "IRQ_ENABLE resets to 0x2"
            assert values[chan_addr(chan, CONTROL)] == 0
            assert values[chan_addr(chan, RD_WINDOW)] == (cfg.nreg - 1) << 32
            assert values[chan_addr(chan, WR_WINDOW)] == (cfg.nreg - 1) << 32
            assert values[chan_addr(chan, LOCK)] == 0
            assert values[chan_addr(chan, RETIRED)] == 0
            assert values[chan_addr(chan, STATUS)] == 0
            assert values[chan_addr(chan, ERR_DETAIL)] == 0
        assert values[global_addr(G_ID)] == ID_VALUE
        assert values[global_addr(G_SCRUB_CTRL)] == 1
        assert values[global_addr(G_FAULT_ENABLE)] == FAULT_UNCORR
        assert values[global_addr(G_INIT_STATUS)] == 1
        for offset in (G_ECC_CORR, G_ECC_UNCORR, G_ECC_LAST, G_FIX_STATUS, G_TMR_MISMATCH,
                       G_FAULT_STATUS, G_FIFO_CORR, G_GS_PARITY, G_DATA_ECC):
            assert values[global_addr(offset)] == 0, GLOBAL_NAME[offset]
        assert int(dut.wb_stall_o.value) == 0

    await bench.guarded(body(), 20 * cfg.nreg + 2000)


@cocotb.test()
async def test_field_positions(dut):
    """Random neighbour values into every read-only field; each register read
    back on every channel page and the global page; PARAMS."""
    bench = await started(dut, 12)
    cfg, rng = bench.cfg, bench.rng

    async def body():
        for _ in range(12):
            for chan in range(cfg.channels):
                bench.status[chan] = random_status(rng)
            # Level and full forced independently, so every bit of both fields shows.
            bench.fifo_force = [(rng.getrandbits(LEVEL_BITS), rng.getrandbits(1))
                                for _ in range(cfg.channels)]
            bench.scrub = {"addr": rng.getrandbits(13), "sweeps": rng.getrandbits(32),
                           "uncorr": rng.getrandbits(32), "last_addr": rng.getrandbits(13),
                           "last_syndrome": rng.getrandbits(8)}
            await bench.cycles(3)
            await bench.dump_and_check()
        # One-hot walk of every status field bit, so no two fields can alias.
        for name, width in STATUS_LAYOUT:
            for bit in range(width):
                value = 1 << bit
                # STATE stays a legal state; ERR_CODE's top bit is walked too
                # (no code uses it yet, but the field is four bits wide).
                if name == "state" and value > MAX_STATE:
                    continue
                chan = rng.randrange(cfg.channels)
                bench.status = [zero_status() for _ in range(cfg.channels)]
                bench.status[chan][name] = value
                await bench.cycles(2)
                for offset in (STATUS, ERR_DETAIL):
                    req = await bench.read(chan_addr(chan, offset))
                    assert req.kind == "ack"
        bench.status = [zero_status() for _ in range(cfg.channels)]
        for level in range(1 << LEVEL_BITS):
            bench.fifo_force = [(level, level & 1)] * cfg.channels
            await bench.cycles(2)
            req = await bench.read(chan_addr(rng.randrange(cfg.channels), STATUS))
            assert req.rdata >> 12 & 0x1F == level | (level & 1) << 4
        bench.fifo_force = None
        req = await bench.read(global_addr(G_PARAMS))
        expect = (cfg.channels | cfg.nreg << 8 | 64 << 24 | cfg.slice_steps << 32
                  | cfg.fifo_depth << 40 | cfg.scrub_interval << 48)
        assert req.rdata == expect, f"PARAMS 0x{req.rdata:x}, expected 0x{expect:x}"
        req = await bench.read(global_addr(G_ID))
        assert req.rdata == ID_VALUE

    await bench.guarded(body(), 40000)


@cocotb.test()
async def test_register_access(dut):
    """RW read-back, W1C, WO, RO behaviour on every channel page and the global
    page; back-to-back pipelined accesses, each read seeing the write before it."""
    bench = await started(dut, 13)
    cfg, rng = bench.cfg, bench.rng

    async def body():
        for chan in range(cfg.channels):
            reqs = []
            for offset in (CMD_LO, IRQ_ENABLE, RD_WINDOW, WR_WINDOW):
                for _ in range(3):
                    # Write then read in consecutive cycles: the read sees the write.
                    reqs.append(bench.submit(True, chan_addr(chan, offset), rng.getrandbits(64)))
                    reqs.append(bench.submit(False, chan_addr(chan, offset)))
            # WO: CONTROL reads 0 and pulses; RO: refused.
            reqs.append(bench.submit(True, chan_addr(chan, CONTROL), 0x7))
            reqs.append(bench.submit(False, chan_addr(chan, CONTROL)))
            reqs.append(bench.submit(True, chan_addr(chan, CONTROL), 0))
            reqs.append(bench.submit(True, chan_addr(chan, CONTROL), ~0x7 & WORD_MASK))
            for bit in (CTRL_RESUME, CTRL_FLUSH, CTRL_CLEAR_FLAGS):
                reqs.append(bench.submit(True, chan_addr(chan, CONTROL), bit))
            for offset in (STATUS, ERR_DETAIL, RETIRED):
                reqs.append(bench.submit(True, chan_addr(chan, offset), rng.getrandbits(64)))
                reqs.append(bench.submit(False, chan_addr(chan, offset)))
            for req in reqs:
                await bench.complete(req)
            kinds = [req.kind for req in reqs]
            assert "dropped" not in kinds
            # CMD_LO holds all 64 bits; the windows only their fields.
            value = rng.getrandbits(64)
            await bench.write(chan_addr(chan, CMD_LO), value)
            req = await bench.read(chan_addr(chan, CMD_LO))
            assert req.rdata == value
            await bench.write(chan_addr(chan, RD_WINDOW), WORD_MASK)
            req = await bench.read(chan_addr(chan, RD_WINDOW))
            assert req.rdata == REG_MASK | REG_MASK << 32, f"RD_WINDOW 0x{req.rdata:x}"
            await bench.write(chan_addr(chan, RD_WINDOW), (cfg.nreg - 1) << 32)
            await bench.write(chan_addr(chan, WR_WINDOW), (cfg.nreg - 1) << 32)
            await bench.write(chan_addr(chan, IRQ_ENABLE), WORD_MASK)
            req = await bench.read(chan_addr(chan, IRQ_ENABLE))
            assert req.rdata == 7, f"IRQ_ENABLE 0x{req.rdata:x}"
            await bench.write(chan_addr(chan, IRQ_ENABLE), IRQ_ERROR)
        # W1C of channel IRQ status: set all three, clear one at a time.
        for chan in range(cfg.channels):
            for kind in ("done", "error", "flag"):
                bench.event(kind, chan)
                await bench.cycles(1)
        await bench.cycles(3)
        for chan in range(cfg.channels):
            req = await bench.read(chan_addr(chan, IRQ_STATUS))
            assert req.rdata == 7
            await bench.write(chan_addr(chan, IRQ_STATUS), IRQ_FLAG)
            req = await bench.read(chan_addr(chan, IRQ_STATUS))
            assert req.rdata == IRQ_DONE | IRQ_ERROR
            await bench.write(chan_addr(chan, IRQ_STATUS), 0)
            req = await bench.read(chan_addr(chan, IRQ_STATUS))
            assert req.rdata == IRQ_DONE | IRQ_ERROR, "writing zero clears nothing"
            await bench.write(chan_addr(chan, IRQ_STATUS), WORD_MASK)
            req = await bench.read(chan_addr(chan, IRQ_STATUS))
            assert req.rdata == 0
        # Global page: RW, W1C and RO.
        reqs = []
        for value in (0, 1, WORD_MASK, 2, 1):
            reqs.append(bench.submit(True, global_addr(G_SCRUB_CTRL), value))
            reqs.append(bench.submit(False, global_addr(G_SCRUB_CTRL)))
        for value in (0, WORD_MASK, 5, 1):
            reqs.append(bench.submit(True, global_addr(G_FAULT_ENABLE), value))
            reqs.append(bench.submit(False, global_addr(G_FAULT_ENABLE)))
        for offset, kind in GLOBAL_TYPE.items():
            if kind == "RO":
                reqs.append(bench.submit(True, global_addr(offset), rng.getrandbits(64)))
                reqs.append(bench.submit(False, global_addr(offset)))
        for req in reqs:
            await bench.complete(req)
        # SCRUB_CTRL drives the scrubber's enable.
        await bench.write(global_addr(G_SCRUB_CTRL), 0)
        await bench.cycles(2)
        assert int(dut.fe_scrub_enable_o.value) == 0
        await bench.write(global_addr(G_SCRUB_CTRL), 1)
        await bench.cycles(2)
        assert int(dut.fe_scrub_enable_o.value) == 1
        # Fault W1C.
        bench.tmr_burst(1)
        bench.fix_pulse(drop=1)
        await bench.cycles(2)
        bench.inject_response(SRC_SCRUB, 5, uncorrectable=1, syndrome=double_error_syndrome(rng))
        await bench.cycles(4)
        req = await bench.read(global_addr(G_FAULT_STATUS))
        assert req.rdata == 7, f"FAULT_IRQ_STATUS 0x{req.rdata:x}"
        await bench.write(global_addr(G_FAULT_STATUS), FAULT_TMR)
        req = await bench.read(global_addr(G_FAULT_STATUS))
        assert req.rdata == FAULT_UNCORR | FAULT_FIX_DROP
        await bench.write(global_addr(G_FAULT_STATUS), WORD_MASK)
        req = await bench.read(global_addr(G_FAULT_STATUS))
        assert req.rdata == 0
        await bench.dump_and_check()

    await bench.guarded(body(), 20000)


@cocotb.test()
async def test_command_push(dut):
    """CMD_LO/CMD_HI pushes on every channel: the 128 bits in the accept cycle,
    ACK the next cycle, back to back; a push to a full FIFO is refused with no
    side effect; a pop makes room again."""
    bench = await started(dut, 14)
    cfg, rng = bench.cfg, bench.rng

    async def body():
        for chan in range(cfg.channels):
            pushes = []
            for _ in range(cfg.fifo_depth):
                low, high = rng.getrandbits(64), rng.getrandbits(64)
                bench.submit(True, chan_addr(chan, CMD_LO), low)
                pushes.append(bench.submit(True, chan_addr(chan, CMD_HI), high))
                pushes[-1].cmd = high << 64 | low
            for req in pushes:
                await bench.complete(req)
                assert req.kind == "ack", f"push {req}: {req.kind}"
            assert bench.fifo[chan] == [req.cmd for req in pushes], "FIFO contents"
            # Full: refused, CMD_HI keeps its value, nothing pushed.
            req = await bench.write(chan_addr(chan, CMD_HI), rng.getrandbits(64))
            assert req.kind == "err", "push to a full FIFO must get ERR"
            req = await bench.read(chan_addr(chan, CMD_HI))
            assert req.rdata == pushes[-1].cmd >> 64, "a refused push changed CMD_HI"
            assert len(bench.fifo[chan]) == cfg.fifo_depth
            # Pop one, push again reusing CMD_LO (the staging register keeps its value).
            bench.pop(chan)
            await bench.cycles(2)
            high = rng.getrandbits(64)
            req = await bench.write(chan_addr(chan, CMD_HI), high)
            assert req.kind == "ack"
            assert bench.fifo[chan][-1] == high << 64 | (pushes[-1].cmd & WORD_MASK)
            # Empty the FIFO again.
            for _ in range(cfg.fifo_depth):
                bench.pop(chan)
                await bench.cycles(1)
            await bench.cycles(2)
        # Pushes to different channels in consecutive cycles, with a full FIFO
        # in between and a push the cycle a pop frees an entry.
        chans = list(range(cfg.channels))
        for round_index in range(3):
            reqs = []
            for chan in chans:
                reqs.append(bench.submit(True, chan_addr(chan, CMD_LO), rng.getrandbits(64)))
            for chan in chans:
                reqs.append(bench.submit(True, chan_addr(chan, CMD_HI), rng.getrandbits(64)))
            for req in reqs:
                await bench.complete(req)
        # Fill channel 0 to full with back-to-back pushes (level rises each
        # cycle, so the push after the last free entry must see FULL).
        for chan in range(cfg.channels):
            bench.fifo[chan] = []
        await bench.cycles(2)
        reqs = [bench.submit(True, chan_addr(0, CMD_HI), rng.getrandbits(64))
                for _ in range(cfg.fifo_depth + 2)]
        for req in reqs:
            await bench.complete(req)
        kinds = [req.kind for req in reqs]
        assert kinds == ["ack"] * cfg.fifo_depth + ["err", "err"], kinds
        await bench.dump_and_check()

    await bench.guarded(body(), 20000)


@cocotb.test()
async def test_err_decode(dut):
    """Every ERR case of the address map, with no side effect: partial SEL,
    misaligned, unmapped channel offsets, channels past CHANNELS, global
    offsets past DATA_ECC, pool registers past NREG, read-only writes."""
    bench = await started(dut, 15)
    cfg, rng = bench.cfg, bench.rng

    async def body():
        # Give every RW register a known value first, so a side effect shows.
        for chan in range(cfg.channels):
            await bench.write(chan_addr(chan, CMD_LO), rng.getrandbits(64))
            await bench.write(chan_addr(chan, CMD_HI), rng.getrandbits(64))
            bench.pop(chan)
            await bench.write(chan_addr(chan, IRQ_ENABLE), 5)
        await bench.cycles(2)
        before = bench.model.regfile(bench.inputs())
        reqs = []
        # Every aligned address of the channel and global pages, read and write.
        for adr in range(0, POOL_BASE, 8):
            where = bench.model.decode(adr, 0xFF)
            reqs.append(bench.submit(False, adr, gap=rng.choice((0, 0, 0, 1))))
            if where[0] == "err" or \
                    (where[0] == "chan" and CHAN_TYPE[where[2]] == "RO") or \
                    (where[0] == "glob" and GLOBAL_TYPE[where[1]] == "RO"):
                reqs.append(bench.submit(True, adr, rng.getrandbits(64)))
                reqs.append(bench.submit(True, adr, WORD_MASK))
        # Pool window past NREG, to the top of the address space.
        top_reg = (0x10000 - POOL_BASE) // 8 - 1
        regs = list(range(cfg.nreg, cfg.nreg + 8)) + [top_reg]
        regs += [rng.randrange(cfg.nreg, top_reg) for _ in range(40)]
        for reg in regs:
            reqs.append(bench.submit(False, pool_addr(reg)))
            reqs.append(bench.submit(True, pool_addr(reg), rng.getrandbits(64)))
        # Partial SEL on every mapped register and the pool window.
        mapped = [chan_addr(chan, offset) for chan in range(cfg.channels) for offset in CHAN_TYPE]
        mapped += [global_addr(offset) for offset in GLOBAL_TYPE]
        mapped += [pool_addr(0), pool_addr(cfg.nreg - 1), pool_addr(rng.randrange(cfg.nreg))]
        for adr in mapped:
            for sel in (0x00, 0x7F, 0xFE, 1 << rng.randrange(8), rng.randrange(1, 0xFF)):
                reqs.append(bench.submit(False, adr, sel=sel))
                reqs.append(bench.submit(True, adr, WORD_MASK, sel=sel))
        # Misaligned addresses of mapped registers.
        for adr in mapped:
            offset = rng.randrange(1, 8)
            reqs.append(bench.submit(False, adr + offset))
            reqs.append(bench.submit(True, adr + offset, WORD_MASK))
        for req in reqs:
            await bench.complete(req)
        await bench.cycles(3)
        after = bench.model.regfile(bench.inputs())
        assert before == after, "model changed: the ERR cases were classified as accesses"
        assert bench.stats.get("window_grant", 0) == 0, "a refused window access reached the port"
        errs = sum(1 for req in reqs if req.kind == "err")
        expected_errs = sum(1 for req in reqs if req.exp_kind == "err")
        bench.dut._log.info(f"{errs} ERR responses of {len(reqs)} requests")
        assert errs == expected_errs
        await bench.dump_and_check()

    await bench.guarded(body(), 60000)


@cocotb.test()
async def test_window_lock(dut):
    """Channel windows: writes reach the checker with their fields; LOCK sets,
    writing 0 does not clear it; window writes while locked get ERR and leave
    the window; other channels keep working."""
    bench = await started(dut, 16)
    cfg, rng = bench.cfg, bench.rng

    async def body():
        for chan in range(cfg.channels):
            rd = (rng.randrange(cfg.nreg), rng.randrange(cfg.nreg))
            wr = (rng.randrange(cfg.nreg), rng.randrange(cfg.nreg))
            await bench.write(chan_addr(chan, RD_WINDOW), rd[0] | rd[1] << 32)
            await bench.write(chan_addr(chan, WR_WINDOW), wr[0] | wr[1] << 32)
            await bench.cycles(1)
            assert bench.chk_rd[chan] == rd and bench.chk_wr[chan] == wr, "window reached checker"
        order = list(range(cfg.channels))
        rng.shuffle(order)
        for index, chan in enumerate(order):
            await bench.write(chan_addr(chan, LOCK), 0)
            req = await bench.read(chan_addr(chan, LOCK))
            assert req.rdata == 0, "writing 0 to LOCK must not set it"
            rd_before, wr_before = bench.chk_rd[chan], bench.chk_wr[chan]
            # LOCK then a window write in the very next cycle: refused.
            reqs = [bench.submit(True, chan_addr(chan, LOCK), WORD_MASK),
                    bench.submit(True, chan_addr(chan, RD_WINDOW), rng.getrandbits(64)),
                    bench.submit(True, chan_addr(chan, WR_WINDOW), rng.getrandbits(64)),
                    bench.submit(False, chan_addr(chan, LOCK)),
                    bench.submit(False, chan_addr(chan, RD_WINDOW)),
                    bench.submit(True, chan_addr(chan, LOCK), 0),
                    bench.submit(False, chan_addr(chan, LOCK)),
                    bench.submit(True, chan_addr(chan, LOCK), 1)]
            for req in reqs:
                await bench.complete(req)
            assert [req.kind for req in reqs] == ["ack", "err", "err", "ack", "ack", "ack", "ack",
                                                  "ack"], [req.kind for req in reqs]
            assert reqs[3].rdata == 1 and reqs[6].rdata == 1
            await bench.cycles(2)
            assert (bench.chk_rd[chan], bench.chk_wr[chan]) == (rd_before, wr_before)
            # Unlocked channels still take window writes.
            for other in order[index + 1:]:
                req = await bench.write(chan_addr(other, WR_WINDOW), rng.getrandbits(13))
                assert req.kind == "ack"
        await bench.dump_and_check()

    await bench.guarded(body(), 20000)


@cocotb.test()
async def test_channel_irq(dut):
    """IRQ status set by DONE, ERROR and FLAG events; enables (ERROR only at
    reset); irq_o is the OR of status and enable; RETIRED counts done and
    failed commands."""
    bench = await started(dut, 17)
    cfg, rng = bench.cfg, bench.rng

    async def body():
        for chan in range(cfg.channels):
            # Reset enables: DONE and FLAG do not raise irq_o, ERROR does.
            for kind in ("done", "flag"):
                bench.event(kind, chan)
                await bench.cycles(4)
                assert int(dut.irq_o.value) >> chan & 1 == 0, f"{kind} raised irq_o at reset enable"
            bench.event("error", chan)
            await bench.cycles(1)
            for _ in range(2):
                await bench.cycles(1)
            assert int(dut.irq_o.value) == 1 << chan, "ERROR raises only its channel's irq_o"
            await bench.write(chan_addr(chan, IRQ_STATUS), IRQ_ERROR)
            await bench.cycles(2)
            assert int(dut.irq_o.value) == 0
            await bench.write(chan_addr(chan, IRQ_ENABLE), IRQ_DONE | IRQ_FLAG)
            await bench.cycles(2)
            assert int(dut.irq_o.value) >> chan & 1, "DONE status raises irq_o once enabled"
            await bench.write(chan_addr(chan, IRQ_STATUS), IRQ_DONE)
            await bench.cycles(2)
            assert int(dut.irq_o.value) >> chan & 1, "FLAG status still pending and enabled"
            await bench.write(chan_addr(chan, IRQ_ENABLE), 0)
            await bench.cycles(2)
            assert int(dut.irq_o.value) == 0
            await bench.write(chan_addr(chan, IRQ_STATUS), WORD_MASK)
        # Random events and enables on all channels; the scoreboard checks
        # irq_o every cycle and RETIRED / IRQ_STATUS on reads.
        for _ in range(300):
            if rng.random() < 0.5:
                chans = rng.sample(range(cfg.channels), rng.randint(1, cfg.channels))
                for chan in chans:
                    bench.event(rng.choice(("done", "error", "flag")), chan)
            await bench.cycles(rng.randint(1, 4))
            if rng.random() < 0.3:
                chan = rng.randrange(cfg.channels)
                offset = rng.choice((IRQ_STATUS, IRQ_ENABLE, RETIRED, IRQ_STATUS))
                data = rng.getrandbits(3) if offset != RETIRED else 0
                await bench.complete(bench.submit(offset != RETIRED, chan_addr(chan, offset), data))
                await bench.cycles(2)
                await bench.read(chan_addr(chan, offset))
        await bench.cycles(3)
        await bench.dump_and_check()
        total = sum(bench.model.retired)
        assert total > 0
        # Done and error in the same cycle on different channels; done, error
        # and flag in consecutive cycles on one channel.
        for chan in range(cfg.channels):
            bench.event("done" if chan % 2 else "error", chan)
        await bench.cycles(1)
        bench.event("done", 0)
        await bench.cycles(1)
        bench.event("error", 0)
        await bench.cycles(1)
        bench.event("flag", 0)
        await bench.cycles(4)
        await bench.dump_and_check()
        # An event in the cycle its bit is written one to clear is kept (clearing
        # it would lose the interrupt); a cycle either side, plain order.
        for chan in range(cfg.channels):
            for kind, bit in (("done", IRQ_DONE), ("error", IRQ_ERROR), ("flag", IRQ_FLAG)):
                for shift in (1, 0, -1):
                    await bench.write(chan_addr(chan, IRQ_STATUS), 7)
                    await bench.race_write(chan_addr(chan, IRQ_STATUS), bit,
                                           lambda kind=kind, chan=chan: bench.event(kind, chan),
                                           shift)
                    req = await bench.read(chan_addr(chan, IRQ_STATUS))
                    assert req.rdata == (0 if shift == 1 else bit), \
                        f"{kind} {shift} cycles before its W1C: IRQ_STATUS 0x{req.rdata:x}"

    await bench.guarded(body(), 30000)


@cocotb.test()
async def test_global_counters(dut):
    """ECC_CORR, ECC_UNCORR and ECC_LAST from pool responses of every source,
    FIX_STATUS, TMR_MISMATCH; fault IRQ status bits, enable (UNCORR only at
    reset) and irq_fault_o."""
    bench = await started(dut, 18)
    cfg, rng = bench.cfg, bench.rng

    async def body():
        # A correctable scrub read: counted, logged, no fault IRQ.
        syndrome = single_error_syndrome(rng)
        bench.inject_response(SRC_SCRUB, 77, corrected=1, syndrome=syndrome)
        await bench.cycles(4)
        req = await bench.read(global_addr(G_ECC_LAST))
        assert req.rdata == 77 | syndrome << 16 | SRC_SCRUB << 24 | 1 << 31, hex(req.rdata)
        assert int(dut.irq_fault_o.value) == 0
        # An uncorrectable command read: fault IRQ (enabled at reset).
        syndrome = double_error_syndrome(rng)
        bench.inject_response(SRC_CMD, cfg.nreg - 1, uncorrectable=1, syndrome=syndrome)
        await bench.cycles(4)
        assert int(dut.irq_fault_o.value) == 1, "an uncorrectable read raises irq_fault_o"
        req = await bench.read(global_addr(G_ECC_LAST))
        assert req.rdata == (cfg.nreg - 1) | syndrome << 16 | SRC_CMD << 24 | 1 << 28 | 1 << 31
        await bench.write(global_addr(G_FAULT_STATUS), FAULT_UNCORR)
        await bench.cycles(2)
        assert int(dut.irq_fault_o.value) == 0
        # TMR and fix-drop faults are disabled at reset.
        bench.tmr_burst(5)
        await bench.cycles(8)
        bench.fix_pulse(drop=1)
        await bench.cycles(4)
        assert int(dut.irq_fault_o.value) == 0, "TMR and FIX_DROP are not enabled at reset"
        req = await bench.read(global_addr(G_FAULT_STATUS))
        assert req.rdata == FAULT_TMR | FAULT_FIX_DROP
        await bench.write(global_addr(G_FAULT_ENABLE), FAULT_TMR)
        await bench.cycles(2)
        assert int(dut.irq_fault_o.value) == 1
        await bench.write(global_addr(G_FAULT_ENABLE), FAULT_FIX_DROP)
        await bench.cycles(2)
        assert int(dut.irq_fault_o.value) == 1
        await bench.write(global_addr(G_FAULT_STATUS), FAULT_FIX_DROP)
        await bench.cycles(2)
        assert int(dut.irq_fault_o.value) == 0
        await bench.write(global_addr(G_FAULT_ENABLE), 7)
        # Random streams of every source; clean responses and invalid noise
        # must not count.
        for _ in range(400):
            choice = rng.random()
            if choice < 0.35:
                src = rng.choice((SRC_SCRUB, SRC_CMD))
                kind = rng.choice(("clean", "corrected", "uncorrectable"))
                bench.inject_response(src, rng.getrandbits(13), corrected=int(kind == "corrected"),
                                      uncorrectable=int(kind == "uncorrectable"),
                                      syndrome=0 if kind == "clean" else
                                      single_error_syndrome(rng) if kind == "corrected" else
                                      double_error_syndrome(rng), data=rng.getrandbits(64),
                                      stale=rng.getrandbits(1) if kind == "clean" else 0)
            elif choice < 0.5:
                bench.fix_pulse(writeback=rng.getrandbits(1), drop=int(rng.random() < 0.3))
            elif choice < 0.6:
                bench.tmr_burst(rng.randint(1, 6))
            await bench.cycles(rng.randint(1, 3))
            if rng.random() < 0.2:
                await bench.cycles(2)
                await bench.read(global_addr(rng.choice((G_ECC_CORR, G_ECC_UNCORR, G_ECC_LAST,
                                                         G_FIX_STATUS, G_TMR_MISMATCH,
                                                         G_FAULT_STATUS))))
            if rng.random() < 0.05:
                await bench.write(global_addr(G_FAULT_STATUS), rng.getrandbits(3))
        # Bus reads with errors: counted with source 4 (bus).
        bench.pool[9] = hsiao.encode(0x1234) ^ (1 << 70)
        bench.pool[10] = hsiao.encode(0x5678) ^ 0b11
        req = await bench.read(pool_addr(9))
        assert req.kind == "ack" and req.rdata == 0x1234
        req = await bench.read(pool_addr(10))
        assert req.kind == "err", "an uncorrectable pool window read gets ERR"
        await bench.cycles(3)
        req = await bench.read(global_addr(G_ECC_LAST))
        assert req.rdata >> 24 & 7 == SRC_BUS and req.rdata & REG_MASK == 10
        assert req.rdata >> 28 & 1 == 1
        await bench.cycles(3)
        await bench.dump_and_check()
        # A fault in the cycle its bit is written one to clear is kept.
        fires = ((FAULT_TMR, lambda: bench.tmr_burst(1)),
                 (FAULT_FIX_DROP, lambda: bench.fix_pulse(drop=1)),
                 (FAULT_UNCORR, lambda: bench.inject_response(
                     SRC_SCRUB, 3, uncorrectable=1, syndrome=double_error_syndrome(rng))))
        for bit, fire in fires:
            for shift in (1, 0, -1):
                await bench.write(global_addr(G_FAULT_STATUS), 7)
                await bench.race_write(global_addr(G_FAULT_STATUS), bit, fire, shift)
                req = await bench.read(global_addr(G_FAULT_STATUS))
                assert req.rdata == (0 if shift == 1 else bit), \
                    f"fault 0x{bit:x} {shift} cycles before its W1C: 0x{req.rdata:x}"
        model = bench.model
        assert model.ecc_corr and model.ecc_uncorr and model.fix_writeback and model.fix_drop
        assert model.tmr_mismatch

    await bench.guarded(body(), 30000)


@cocotb.test()
async def test_counter_saturation(dut):
    """Counters stop at all ones. Counting to 2^32 takes too long, so each
    counter's flop is preset through the simulator to two below the top and
    then stepped past it by real events."""
    bench = await started(dut, 19)
    cfg, rng = bench.cfg, bench.rng
    fe = dut.u_dut
    near = COUNTER_MAX - 2

    def counter(path):
        handle = fe
        for part in path:
            handle = handle[part] if isinstance(part, int) else getattr(handle, part)
        return handle.count_q

    async def body():
        await bench.cycles(1)
        counter(("u_ecc_corr_count",)).value = near
        counter(("u_ecc_uncorr_count",)).value = near
        counter(("u_fix_writeback_count",)).value = near
        counter(("u_fix_drop_count",)).value = near
        counter(("u_tmr_mismatch_count",)).value = near
        for name in ("u_gs_parity_count", "u_acc_corr_count", "u_acc_uncorr_count"):
            counter((name,)).value = near
        for chan in range(cfg.channels):
            counter(("gen_chan_page", chan, "u_retired_count")).value = near
        model = bench.model
        model.ecc_corr = model.ecc_uncorr = model.fix_writeback = model.fix_drop = near
        model.tmr_mismatch = near
        model.gs_parity = model.acc_corr = model.acc_uncorr = near
        model.retired = [near] * cfg.channels
        bench.settle = 3
        await bench.cycles(3)
        await bench.dump_and_check()
        for _ in range(4):
            bench.inject_response(SRC_SCRUB, 1, corrected=1, syndrome=single_error_syndrome(rng))
            bench.inject_response(SRC_CMD, 2, uncorrectable=1, syndrome=double_error_syndrome(rng))
            bench.fix_pulse(writeback=1, drop=1)
            bench.data_pulses([(1, 1, 1)])
            for chan in range(cfg.channels):
                bench.event("done" if chan % 2 else "error", chan)
            await bench.cycles(3)
        bench.tmr_burst(6)
        await bench.cycles(10)
        assert model.ecc_corr == COUNTER_MAX and model.retired[0] == COUNTER_MAX
        reqs = await bench.dump_and_check()
        values = {req.adr: req.rdata for req in reqs}
        for offset in (G_ECC_CORR, G_ECC_UNCORR, G_TMR_MISMATCH, G_GS_PARITY):
            assert values[global_addr(offset)] == COUNTER_MAX, GLOBAL_NAME[offset]
        assert values[global_addr(G_FIX_STATUS)] == COUNTER_MAX | COUNTER_MAX << 32
        assert values[global_addr(G_DATA_ECC)] == COUNTER_MAX | COUNTER_MAX << 32
        for chan in range(cfg.channels):
            assert values[chan_addr(chan, RETIRED)] == COUNTER_MAX

    await bench.guarded(body(), 5000)


@cocotb.test()
async def test_pool_window(dut):
    """Pool window reads and writes: STALL held, write ACK the cycle after the
    grant with the Hsiao codeword, read answered three cycles after the grant
    with the pool's data; corrected and uncorrectable reads; writes inside an
    active range refused, before acceptance, while waiting for the port, and in
    the very cycle the port frees; reads inside an active range served."""
    bench = Bench(dut, 20)
    await bench.start()
    cfg, rng = bench.cfg, bench.rng

    async def body():
        # Before zeroize ends the port grants nothing: the read waits, stalled.
        req = bench.submit(False, pool_addr(3))
        await bench.wait_until(lambda: req.accept is not None, 50, "acceptance")
        await bench.cycles(20)
        assert req.kind is None and int(dut.wb_stall_o.value) == 1
        await bench.wait_init()
        await bench.complete(req)
        assert req.kind == "ack" and req.rdata == 0
        # Writes then reads back, port free.
        values = {}
        for reg in [0, cfg.nreg - 1] + rng.sample(range(1, cfg.nreg - 1), 10):
            values[reg] = rng.getrandbits(64)
            bench.submit(True, pool_addr(reg), values[reg])
        for reg in values:
            req = await bench.read(pool_addr(reg))
            assert req.kind == "ack" and req.rdata == values[reg]
        # Port busy at random: waits of random length.
        bench.port_free = lambda cycle: rng.random() < 0.3
        reqs = []
        for _ in range(60):
            reg = rng.randrange(cfg.nreg)
            if rng.random() < 0.5:
                values[reg] = rng.getrandbits(64)
                reqs.append(bench.submit(True, pool_addr(reg), values[reg], gap=rng.randint(0, 2)))
            else:
                reqs.append(bench.submit(False, pool_addr(reg), gap=rng.randint(0, 2)))
                reqs.append(bench.submit(False, chan_addr(rng.randrange(cfg.channels), STATUS)))
        for req in reqs:
            await bench.complete(req)
            assert req.kind == "ack"
        # Port busy for a long stretch: STALL held throughout.
        bench.port_free = lambda cycle: False
        req = bench.submit(True, pool_addr(5), 0xDEAD_BEEF)
        await bench.cycles(40)
        assert req.kind is None
        bench.port_free = lambda cycle: True
        await bench.complete(req)
        # Corrected reads at every codeword bit position (data and check bits).
        for position in range(hsiao.CODE_BITS):
            reg = rng.randrange(cfg.nreg)
            data = rng.getrandbits(64)
            bench.pool[reg] = hsiao.encode(data) ^ (1 << position)
            req = await bench.read(pool_addr(reg))
            assert req.kind == "ack" and req.rdata == data, f"corrected read, bit {position}"
        # Uncorrectable reads: ERR, counted, logged, fault IRQ.
        for _ in range(6):
            reg = rng.randrange(cfg.nreg)
            first, second = rng.sample(range(hsiao.CODE_BITS), 2)
            bench.pool[reg] = hsiao.encode(rng.getrandbits(64)) ^ (1 << first) ^ (1 << second)
            req = await bench.read(pool_addr(reg))
            assert req.kind == "err"
            # Software rewrites the lost word; a fresh codeword reads clean.
            req = await bench.write(pool_addr(reg), reg)
            req = await bench.read(pool_addr(reg))
            assert req.kind == "ack" and req.rdata == reg
        await bench.cycles(3)
        assert int(dut.irq_fault_o.value) == 1
        await bench.dump_and_check()
        # Active ranges: reads are served, writes refused; range edges inclusive.
        head, tail = 100 % cfg.nreg, 140 % cfg.nreg
        bench.set_range(1, (head, tail))
        await bench.cycles(1)
        for reg in (head, tail, (head + tail) // 2):
            old = bench.pool.get(reg, 0)
            req = await bench.write(pool_addr(reg), rng.getrandbits(64))
            assert req.kind == "err", f"window write into an active range, register {reg}"
            assert bench.pool.get(reg, 0) == old
            req = await bench.read(pool_addr(reg))
            assert req.kind == "ack", "a window read of an active range is served"
        for reg in (head - 1, tail + 1):
            req = await bench.write(pool_addr(reg), rng.getrandbits(64))
            assert req.kind == "ack", f"register {reg} is outside the active range"
        bench.set_range(1, None)
        # A hit that appears while the write waits for a busy port.
        for delay in (1, 2, 3, 6):
            bench.port_free = lambda cycle: False
            reg = rng.randrange(cfg.nreg)
            old = bench.pool.get(reg, 0)
            req = bench.submit(True, pool_addr(reg), rng.getrandbits(64))
            await bench.wait_until(lambda: req.accept is not None, 50, "acceptance")
            await bench.cycles(delay)
            bench.set_range(2, (reg, reg))
            await bench.cycles(4)
            bench.port_free = lambda cycle: True
            await bench.complete(req)
            assert req.kind == "err", f"hit after {delay} waiting cycles"
            assert bench.pool.get(reg, 0) == old
            bench.set_range(2, None)
            await bench.cycles(2)
        # The port request is a flop: the range check of one cycle decides the
        # request of the next (specification: Wishbone timing). A range that
        # appears one cycle before the port frees stops the write; one that
        # appears in the very cycle the port frees is too late to withdraw
        # the request, and the write, granted in that cycle, completes.
        for delay in (1, 2, 5):
            for lead, granted in ((1, False), (2, False), (0, True)):
                reg = rng.randrange(cfg.nreg)
                data = rng.getrandbits(64)
                old = bench.pool.get(reg, 0)
                release = {}
                bench.port_free = lambda cycle: "at" in release and cycle >= release["at"]
                req = bench.submit(True, pool_addr(reg), data)
                await bench.wait_until(lambda: req.accept is not None, 50, "acceptance")
                await bench.cycles(delay)
                release["at"] = bench.cycle + 3
                bench.set_range_at(release["at"] - lead, 3, (max(reg - 2, 0), reg))
                await bench.complete(req)
                what = f"range {lead} cycles before the port frees (delay {delay})"
                if granted:
                    assert req.kind == "ack", f"{what}: {req.kind}, expected ACK"
                    assert req.win.granted == release["at"], f"{what}: grant {req.win.granted}"
                    assert bench.pool.get(reg) == hsiao.encode(data), f"{what}: write lost"
                else:
                    assert req.kind == "err", f"{what}: {req.kind}, expected ERR"
                    assert bench.pool.get(reg, 0) == old, f"{what}: the refused write reached the pool"
                await bench.cycles(2)
                bench.set_range(3, None)
                await bench.cycles(2)
        assert bench.stats.get("window_write_granted_in_hit_cycle", 0) == 3, bench.stats
        bench.port_free = lambda cycle: True
        # Window accesses back to back with register accesses in between.
        reqs = []
        for _ in range(30):
            reg = rng.randrange(cfg.nreg)
            reqs.append(bench.submit(rng.getrandbits(1), pool_addr(reg), rng.getrandbits(64)))
            reqs.append(bench.submit(False, global_addr(G_ECC_CORR)))
        for req in reqs:
            await bench.complete(req)
            assert req.kind == "ack"

    await bench.guarded(body(), 40000)


@cocotb.test()
async def test_cyc_drop(dut):
    """CYC dropped before the grant abandons a window access (no pool access,
    no response); after the grant the access completes and its response is
    dropped; a register response pending when CYC drops is dropped too."""
    bench = await started(dut, 21)
    cfg, rng = bench.cfg, bench.rng

    async def body():
        for we in (0, 1):
            for drop_cycles in (1, 3):
                bench.port_free = lambda cycle: False
                reg = rng.randrange(cfg.nreg)
                old = bench.pool.get(reg, 0)
                req = bench.submit(we, pool_addr(reg), rng.getrandbits(64))
                await bench.wait_until(lambda: req.accept is not None, 50, "acceptance")
                await bench.cycles(rng.randint(1, 4))
                bench.drop_now(drop_cycles)
                await bench.complete(req)
                assert req.kind == "dropped"
                await bench.cycles(drop_cycles)
                bench.port_free = lambda cycle: True
                await bench.cycles(6)
                assert bench.stats.get("window_grant", 0) == 0 or bench.pool.get(reg, 0) == old
                follow = await bench.read(chan_addr(0, IRQ_ENABLE))
                assert follow.kind == "ack"
                assert bench.pool.get(reg, 0) == old, "an abandoned write reached the pool"
        grants = bench.stats.get("window_grant", 0)
        assert grants == 0, "an abandoned access was granted"
        # Dropped after the grant: the access completes, its response is dropped.
        for we, drop_cycles in ((0, 1), (1, 1), (0, 2), (1, 3), (0, 4)):
            reg = rng.randrange(cfg.nreg)
            data = rng.getrandbits(64)
            bench.port_free = lambda cycle: True
            req = bench.submit(we, pool_addr(reg), data)

            def drop_at_grant(cycle, sig, req=req, drop_cycles=drop_cycles):
                # CYC low from the cycle after the grant, before the response.
                if req.win is not None and req.win.granted == cycle:
                    bench.drop_now(drop_cycles)

            bench.monitor_hooks = [drop_at_grant]
            await bench.complete(req)
            bench.monitor_hooks = []
            assert req.kind == "dropped"
            follow = [bench.submit(False, chan_addr(1 % cfg.channels, IRQ_ENABLE)),
                      bench.submit(False, pool_addr(reg)),
                      bench.submit(False, global_addr(G_ID))]
            for item in follow:
                await bench.complete(item)
                assert item.kind == "ack"
            if we:
                assert bench.pool[reg] == hsiao.encode(data), "the granted write completes"
                assert follow[1].rdata == data
        # A register response pending when CYC drops.
        for _ in range(4):
            req = bench.submit(False, global_addr(G_ID))
            bench.submit_drop(rng.randint(1, 3))
            follow = bench.submit(False, global_addr(G_PARAMS))
            await bench.complete(req)
            await bench.complete(follow)
            assert req.kind == "dropped" and follow.kind == "ack"
        # Idle periods with CYC low between bursts, gaps with STB low.
        for _ in range(20):
            reqs = [bench.submit(False, chan_addr(rng.randrange(cfg.channels), STATUS),
                                 gap=rng.randint(0, 3)) for _ in range(rng.randint(1, 4))]
            bench.submit_drop(rng.randint(1, 3), wait_empty=True)
            for req in reqs:
                await bench.complete(req)
                assert req.kind == "ack"
        await bench.dump_and_check()

    await bench.guarded(body(), 20000)


def random_request(bench, rng):
    """One request of the random mix: every region, every kind, errors."""
    cfg = bench.cfg
    chan = rng.randrange(cfg.channels)
    roll = rng.random()
    gap = 0 if rng.random() < 0.6 else rng.randint(1, 3)
    if roll < 0.30:
        offset = rng.choice(list(CHAN_TYPE))
        return [bench.submit(False, chan_addr(chan, offset), gap=gap)]
    if roll < 0.40:
        offset = rng.choice(list(GLOBAL_TYPE))
        return [bench.submit(False, global_addr(offset), gap=gap)]
    if roll < 0.55:
        offset = rng.choice((CMD_LO, IRQ_ENABLE, IRQ_STATUS, CONTROL, RD_WINDOW, WR_WINDOW,
                             CMD_LO, CMD_HI))
        if offset == CMD_HI:
            return [bench.submit(True, chan_addr(chan, CMD_LO), rng.getrandbits(64), gap=gap),
                    bench.submit(True, chan_addr(chan, CMD_HI), rng.getrandbits(64))]
        data = rng.getrandbits(64) if offset not in (IRQ_STATUS, CONTROL) else rng.getrandbits(3)
        return [bench.submit(True, chan_addr(chan, offset), data, gap=gap)]
    if roll < 0.58:
        offset = rng.choice((G_SCRUB_CTRL, G_FAULT_ENABLE, G_FAULT_STATUS))
        return [bench.submit(True, global_addr(offset), rng.getrandbits(3), gap=gap)]
    if roll < 0.59:
        return [bench.submit(True, chan_addr(chan, LOCK), 1, gap=gap)]
    if roll < 0.82:
        reg = rng.randrange(cfg.nreg)
        if rng.random() < 0.1:
            data = rng.getrandbits(64)
            flips = rng.sample(range(hsiao.CODE_BITS), 1 if rng.random() < 0.8 else 2)
            word = hsiao.encode(data)
            for position in flips:
                word ^= 1 << position
            bench.pool[reg] = word
        return [bench.submit(rng.getrandbits(1), pool_addr(reg), rng.getrandbits(64), gap=gap)]
    # Error cases.
    kind = rng.randrange(5)
    if kind == 0:
        return [bench.submit(rng.getrandbits(1), chan_addr(chan, rng.choice(list(CHAN_TYPE))),
                             rng.getrandbits(64), sel=rng.randrange(0xFF), gap=gap)]
    if kind == 1:
        return [bench.submit(rng.getrandbits(1), rng.getrandbits(16) | rng.randrange(1, 8),
                             rng.getrandbits(64), gap=gap)]
    if kind == 2:
        return [bench.submit(True, chan_addr(chan, rng.choice((STATUS, ERR_DETAIL, RETIRED))),
                             rng.getrandbits(64), gap=gap)]
    if kind == 3:
        return [bench.submit(rng.getrandbits(1), pool_addr(rng.randrange(cfg.nreg, 0x1E00)),
                             rng.getrandbits(64), gap=gap)]
    return [bench.submit(rng.getrandbits(1), rng.randrange(0, POOL_BASE) & ~7,
                         rng.getrandbits(64), gap=gap)]


@cocotb.test()
async def test_random_traffic(dut):
    """Random pipelined traffic with random STB gaps, CYC idles and drops, a
    busy port, active ranges that come and go, FIFO pops, neighbour events
    and pool upsets; the scoreboard checks every cycle, then every register."""
    bench = await started(dut, 22)
    cfg, rng = bench.cfg, bench.rng
    bench.port_free = lambda cycle: rng.random() < 0.6
    running = {"on": True}
    # FIFO correction reports draw from their own generator.
    report_rng = random.Random(2200)

    async def background():
        while running["on"]:
            await RisingEdge(dut.clk_i)
            if bench.in_reset:
                continue
            roll = rng.random()
            if roll < 0.08:
                bench.pop(rng.randrange(cfg.channels))
            elif roll < 0.10:
                bench.status[rng.randrange(cfg.channels)] = random_status(rng)
            elif roll < 0.12:
                bench.event(rng.choice(("done", "error", "flag")), rng.randrange(cfg.channels))
            elif roll < 0.14:
                index = rng.randrange(TB_RANGES)
                if bench.ranges[index] is None:
                    head = rng.randrange(cfg.nreg)
                    bench.set_range(index, (head, min(cfg.nreg - 1, head + rng.randrange(40))))
                else:
                    bench.set_range(index, None)
            elif roll < 0.15:
                bench.inject_response(rng.choice((SRC_SCRUB, SRC_CMD)), rng.getrandbits(13),
                                      corrected=1, syndrome=single_error_syndrome(rng))
            elif roll < 0.16:
                bench.fix_pulse(writeback=1, drop=rng.getrandbits(1))
            elif roll < 0.165:
                bench.tmr_burst(rng.randint(1, 3))
            elif roll < 0.175:
                bench.scrub["addr"] = rng.getrandbits(13)
                bench.scrub["sweeps"] = rng.getrandbits(32)
            if report_rng.random() < 0.03:
                bench.fifo_reports([report_rng.getrandbits(cfg.channels)])

    async def body():
        cocotb.start_soon(background())
        reqs = []
        for index in range(2500):
            reqs.extend(random_request(bench, rng))
            if rng.random() < 0.02:
                bench.submit_drop(rng.randint(1, 3), wait_empty=rng.random() < 0.7)
            while len(bench.queue) > 16:
                await RisingEdge(dut.clk_i)
        await bench.drain(limit=20000)
        running["on"] = False
        bench.ranges = [None] * TB_RANGES
        await bench.cycles(4)
        await bench.dump_and_check()
        kinds = {}
        for req in reqs:
            kinds[req.kind] = kinds.get(req.kind, 0) + 1
        bench.dut._log.info(f"random traffic: {kinds}; {bench.stats}")
        assert None not in kinds, "a request never completed"
        for name in ("window_grant", "window_write_hit", "push", "err_write_refused", "dropped"):
            assert bench.stats.get(name, 0) > 0, f"random traffic never exercised {name}"

    await bench.guarded(body(), 60000)


@cocotb.test()
async def test_reset_in_operation(dut):
    """Reset asserted while a window access waits and registers hold values:
    every register returns to its reset value, no stray response follows;
    requests presented during reset meet STALL high and get no response."""
    bench = await started(dut, 23)
    cfg, rng = bench.cfg, bench.rng

    async def body():
        for chan in range(cfg.channels):
            await bench.write(chan_addr(chan, IRQ_ENABLE), 7)
            await bench.write(chan_addr(chan, WR_WINDOW), rng.getrandbits(64))
            await bench.write(chan_addr(chan, LOCK), 1)
            bench.event("done", chan)
        await bench.write(global_addr(G_SCRUB_CTRL), 0)
        await bench.write(global_addr(G_FAULT_ENABLE), 7)
        bench.tmr_burst(3)
        await bench.cycles(5)
        bench.port_free = lambda cycle: False
        req = bench.submit(True, pool_addr(7), 0x1234)
        await bench.wait_until(lambda: req.accept is not None, 50, "acceptance")
        await bench.cycles(2)
        bench.reset_bus_noise = True
        await bench.reset(cycles=6)
        assert bench.stats.get("requests presented in reset", 0) >= 5, bench.stats
        assert req.kind == "reset"
        bench.port_free = lambda cycle: True
        assert int(dut.fe_scrub_enable_o.value) == 1
        await bench.wait_init()
        await bench.dump_and_check()
        assert 7 not in bench.pool, "the write pending at reset reached the pool"
        req = await bench.write(chan_addr(0, RD_WINDOW), 5 | 9 << 32)
        assert req.kind == "ack", "LOCK clears on reset"

    await bench.guarded(body(), 20000)


@cocotb.test()
async def test_cocotbext_wishbone_master(dut):
    """cocotbext-wishbone's WishboneMaster drives registers, an ERR case and
    the pool window; the scoreboard checks each access passively."""
    from cocotbext.wishbone.driver import WBOp, WishboneMaster
    bench = Bench(dut, 24, drive_bus=False)
    for name, value in (("wb_cyc_i", 0), ("wb_stb_i", 0), ("wb_we_i", 0), ("wb_adr_i", 0),
                        ("wb_dat_i", 0), ("wb_sel_i", 0xFF)):
        getattr(dut, name).value = value
    await bench.start()
    await bench.wait_init()
    wbm = WishboneMaster(dut, None, dut.clk_i, width=64, timeout=200, signals_dict={
        "cyc": "wb_cyc_i", "stb": "wb_stb_i", "we": "wb_we_i", "adr": "wb_adr_i",
        "datwr": "wb_dat_i", "datrd": "wb_dat_o", "ack": "wb_ack_o", "sel": "wb_sel_i",
        "err": "wb_err_o", "stall": "wb_stall_o"})

    async def body():
        ops = [WBOp(global_addr(G_ID), sel=0xFF), WBOp(global_addr(G_PARAMS), sel=0xFF),
               WBOp(chan_addr(0, IRQ_ENABLE), dat=5, sel=0xFF),
               WBOp(chan_addr(0, IRQ_ENABLE), sel=0xFF),
               WBOp(chan_addr(0, STATUS), sel=0x0F),
               WBOp(pool_addr(12), dat=0x0123_4567_89AB_CDEF, sel=0xFF),
               WBOp(pool_addr(12), sel=0xFF)]
        results = await wbm.send_cycle(ops)
        codes = [res.ack for res in results]
        assert codes == [1, 1, 1, 1, 2, 1, 1], codes
        assert int(results[0].datrd) == ID_VALUE
        assert int(results[3].datrd) == 5
        assert int(results[6].datrd) == 0x0123_4567_89AB_CDEF
        await bench.cycles(3)
        assert bench.stats.get("reg_ack", 0) == 4 and bench.stats.get("decode_err", 0) == 1
        assert bench.stats.get("window_ack", 0) == 2

    await bench.guarded(body(), 5000)


@cocotb.test()
async def test_fifo_corr(dut):
    """FIFO_CORR (global page 0x68): reset 0, one count per report of each
    FIFO, several FIFOs reporting in one cycle, reads next to reports, writes
    refused with ERR (read-only) and no effect."""
    bench = await started(dut, 25)
    cfg, rng = bench.cfg, bench.rng
    every = (1 << cfg.channels) - 1

    async def body():
        req = await bench.read(global_addr(G_FIFO_CORR))
        assert req.kind == "ack" and req.rdata == 0, f"FIFO_CORR at reset: {req.rdata}"
        # One report on each channel in turn, read back after each.
        for chan in range(cfg.channels):
            bench.fifo_reports([1 << chan])
            await bench.cycles(3)
            req = await bench.read(global_addr(G_FIFO_CORR))
            assert req.rdata == chan + 1, f"FIFO_CORR {req.rdata} after {chan + 1} reports"
        # Every FIFO at once, then a burst of random vectors on consecutive cycles.
        bench.fifo_reports([every, every, 0, every])
        await bench.cycles(6)
        req = await bench.read(global_addr(G_FIFO_CORR))
        assert req.rdata == cfg.channels * 4, f"FIFO_CORR {req.rdata}"
        for _ in range(60):
            bench.fifo_reports([rng.getrandbits(cfg.channels) for _ in range(rng.randint(1, 6))])
            # Reads back to back with the reports: the scoreboard accepts the
            # count of the cycle or the one before, as for every counter.
            for _ in range(rng.randint(0, 3)):
                bench.submit(False, global_addr(G_FIFO_CORR), gap=rng.choice((0, 0, 1)))
            await bench.cycles(rng.randint(1, 8))
        await bench.drain()
        await bench.cycles(3)
        count = bench.model.fifo_corr
        req = await bench.read(global_addr(G_FIFO_CORR))
        assert req.rdata == count and count > cfg.channels * 4
        # Read-only: a write gets ERR and changes nothing; other counters stay.
        for value in (0, WORD_MASK, rng.getrandbits(64)):
            req = await bench.write(global_addr(G_FIFO_CORR), value)
            assert req.kind == "err", "a write to FIFO_CORR must get ERR"
        req = await bench.read(global_addr(G_FIFO_CORR))
        assert req.rdata == count
        for offset in (G_ECC_CORR, G_ECC_UNCORR, G_FIX_STATUS, G_TMR_MISMATCH):
            req = await bench.read(global_addr(offset))
            assert req.rdata == 0, f"{GLOBAL_NAME[offset]} moved with FIFO reports"
        # The next address past DATA_ECC, the last global register, is unmapped.
        req = await bench.read(global_addr(G_DATA_ECC + 8))
        assert req.kind == "err"
        await bench.dump_and_check()

    await bench.guarded(body(), 20000)


@cocotb.test()
async def test_ecc_last_sources(dut):
    """ECC counters and ECC_LAST take a pool response of any source: the
    specification's codes 0 init, 1 fix, 2 scrub, 3 write queue, 5 command and
    6 gather/scatter here (4, the bus, comes from window reads elsewhere),
    corrected and uncorrectable, every address and syndrome field bit."""
    bench = await started(dut, 26)
    cfg, rng = bench.cfg, bench.rng
    codes = {"init": SRC_INIT, "fix": SRC_FIX, "scrub": SRC_SCRUB, "write queue": SRC_WQ,
             "command": SRC_CMD, "gather/scatter": SRC_GS}
    assert list(codes.values()) == [0, 1, 2, 3, 5, 6]

    async def body():
        corr = uncorr = 0
        for name, code in codes.items():
            for uncorrectable in (0, 1):
                addr = rng.getrandbits(13)
                syndrome = (double_error_syndrome(rng) if uncorrectable
                            else single_error_syndrome(rng))
                bench.inject_response(code, addr, corrected=1 - uncorrectable,
                                      uncorrectable=uncorrectable, syndrome=syndrome,
                                      data=rng.getrandbits(64))
                await bench.cycles(3)
                corr += 1 - uncorrectable
                uncorr += uncorrectable
                req = await bench.read(global_addr(G_ECC_LAST))
                expect = addr | syndrome << 16 | code << 24 | uncorrectable << 28 | 1 << 31
                assert req.rdata == expect, (
                    f"ECC_LAST 0x{req.rdata:x} after a {name} response, expected 0x{expect:x}")
                req = await bench.read(global_addr(G_ECC_CORR))
                assert req.rdata == corr, f"ECC_CORR {req.rdata} after a {name} response"
                req = await bench.read(global_addr(G_ECC_UNCORR))
                assert req.rdata == uncorr, f"ECC_UNCORR {req.rdata} after a {name} response"
        # A clean response of any source leaves everything as it was.
        for code in codes.values():
            bench.inject_response(code, rng.getrandbits(13), data=rng.getrandbits(64))
        await bench.cycles(len(codes) + 3)
        # Gather/scatter responses back to back with others.
        for _ in range(40):
            code = rng.choice(list(codes.values()))
            kind = rng.random()
            bench.inject_response(code, rng.getrandbits(13), corrected=int(kind < 0.5),
                                  uncorrectable=int(0.5 <= kind < 0.7),
                                  syndrome=single_error_syndrome(rng) if kind < 0.5 else
                                  double_error_syndrome(rng) if kind < 0.7 else 0)
            await bench.cycles(rng.randint(1, 2))
        await bench.cycles(4)
        await bench.dump_and_check()
        assert bench.model.ecc_corr > corr and bench.model.ecc_uncorr > uncorr

    await bench.guarded(body(), 10000)


@cocotb.test()
async def test_push_structure(dut):
    """Push decode: back-to-back CMD_HI pushes to one channel and to several,
    each FIFO written in its accept cycle with its own CMD_LO; a push to a full
    FIFO refused between accepted pushes to others; pushes next to a FLUSH;
    CMD_HI-like addresses that are no push (other pages, SEL, alignment)."""
    bench = await started(dut, 27)
    cfg, rng = bench.cfg, bench.rng

    async def body():
        # Back to back to one channel: CMD_HI only, CMD_LO kept.
        for chan in range(cfg.channels):
            low = rng.getrandbits(64)
            await bench.write(chan_addr(chan, CMD_LO), low)
            highs = [rng.getrandbits(64) for _ in range(cfg.fifo_depth)]
            reqs = [bench.submit(True, chan_addr(chan, CMD_HI), high) for high in highs]
            for req in reqs:
                await bench.complete(req)
            accepts = [req.accept for req in reqs]
            assert accepts == list(range(accepts[0], accepts[0] + len(reqs))), accepts
            assert [req.kind for req in reqs] == ["ack"] * cfg.fifo_depth
            assert bench.fifo[chan] == [high << 64 | low for high in highs]
            for _ in range(cfg.fifo_depth):
                bench.pop(chan)
                await bench.cycles(1)
        # Back to back across channels: each push takes its own channel's CMD_LO.
        lows = [rng.getrandbits(64) for _ in range(cfg.channels)]
        for chan in range(cfg.channels):
            await bench.write(chan_addr(chan, CMD_LO), lows[chan])
        for _ in range(3):
            order = [rng.randrange(cfg.channels) for _ in range(2 * cfg.channels)]
            reqs = []
            for chan in order:
                if len(bench.fifo[chan]) + sum(1 for item in reqs if item[0] == chan) \
                        < cfg.fifo_depth:
                    high = rng.getrandbits(64)
                    reqs.append((chan, high, bench.submit(True, chan_addr(chan, CMD_HI), high)))
            expected = [list(entries) for entries in bench.fifo]
            for chan, high, req in reqs:
                await bench.complete(req)
                assert req.kind == "ack", f"push to channel {chan}: {req.kind}"
                expected[chan].append(high << 64 | lows[chan])
            assert bench.fifo == expected
            for chan in range(cfg.channels):
                for _ in range(len(bench.fifo[chan])):
                    bench.pop(chan)
                    await bench.cycles(1)
            await bench.cycles(2)
        # A full FIFO between others: refused, the neighbours' pushes accepted
        # in the cycles before and after.
        full_chan = rng.randrange(cfg.channels)
        for _ in range(cfg.fifo_depth):
            await bench.write(chan_addr(full_chan, CMD_HI), rng.getrandbits(64))
        others = [chan for chan in range(cfg.channels) if chan != full_chan] or [full_chan]
        for _ in range(4):
            before, after = rng.choice(others), rng.choice(others)
            reqs = [bench.submit(True, chan_addr(before, CMD_HI), rng.getrandbits(64)),
                    bench.submit(True, chan_addr(full_chan, CMD_HI), rng.getrandbits(64)),
                    bench.submit(True, chan_addr(after, CMD_HI), rng.getrandbits(64))]
            for req in reqs:
                await bench.complete(req)
            kinds = [req.kind for req in reqs]
            expect_kinds = ["ack" if chan != full_chan else "err"
                            for chan in (before, full_chan, after)]
            assert kinds == expect_kinds, (kinds, expect_kinds)
            for chan in range(cfg.channels):
                if chan != full_chan:
                    while bench.fifo[chan]:
                        bench.pop(chan)
                        await bench.cycles(1)
        assert len(bench.fifo[full_chan]) == cfg.fifo_depth
        # Pushes next to a FLUSH of the same channel: both pulses in their
        # accept cycles (the scheduler keeps a push of the flush cycle).
        for _ in range(6):
            chan = rng.randrange(cfg.channels)
            bench.fifo[chan] = []
            await bench.cycles(2)
            reqs = [bench.submit(True, chan_addr(chan, CMD_HI), rng.getrandbits(64)),
                    bench.submit(True, chan_addr(chan, CONTROL), CTRL_FLUSH),
                    bench.submit(True, chan_addr(chan, CMD_HI), rng.getrandbits(64))]
            for req in reqs:
                await bench.complete(req)
            assert [req.kind for req in reqs] == ["ack"] * 3
            assert [req.accept for req in reqs] == list(range(reqs[0].accept,
                                                              reqs[0].accept + 3))
        # Addresses near CMD_HI that are no push: ERR or a plain access,
        # never a push pulse (the scoreboard fails any push not expected).
        for chan in range(cfg.channels):
            bench.fifo[chan] = []
        await bench.cycles(2)
        near = [global_addr(CMD_HI), POOL_BASE + CMD_HI, cfg.channels * CHAN_PAGE + CMD_HI,
                chan_addr(0, CMD_HI) | 0x4000, chan_addr(0, CMD_HI) | 0x8000,
                chan_addr(0, CMD_HI) + 0x80]
        reqs = []
        for adr in near:
            reqs.append(bench.submit(True, adr, rng.getrandbits(64)))
        for chan in range(cfg.channels):
            for offset in range(1, 8):
                reqs.append(bench.submit(True, chan_addr(chan, CMD_HI) + offset, WORD_MASK))
            reqs.append(bench.submit(True, chan_addr(chan, CMD_HI), WORD_MASK,
                                     sel=rng.randrange(0xFF)))
        for req in reqs:
            await bench.complete(req)
        assert all(not entries for entries in bench.fifo), "a push from an address near CMD_HI"
        assert bench.stats.get("push", 0) > 0
        await bench.dump_and_check()

    await bench.guarded(body(), 30000)


@cocotb.test()
async def test_fifo_corr_saturation(dut):
    """FIFO_CORR stops at all ones when several FIFOs report in the cycle that
    would carry past it. The count's flop is preset through the simulator, so
    this test runs in a build without the bound checker (which counts every
    report itself)."""
    bench = await started(dut, 28)
    cfg = bench.cfg
    every = (1 << cfg.channels) - 1

    async def body():
        await bench.cycles(1)
        near = COUNTER_MAX - cfg.channels - 1
        dut.u_dut.u_fifo_corr_count.count_q.value = near
        bench.model.fifo_corr = near
        bench.settle = 3
        await bench.cycles(3)
        req = await bench.read(global_addr(G_FIFO_CORR))
        assert req.rdata == near
        bench.fifo_reports([1])
        await bench.cycles(3)
        req = await bench.read(global_addr(G_FIFO_CORR))
        assert req.rdata == near + 1
        bench.fifo_reports([every, every, every])
        await bench.cycles(5)
        req = await bench.read(global_addr(G_FIFO_CORR))
        assert req.rdata == COUNTER_MAX, f"FIFO_CORR 0x{req.rdata:x} did not saturate"
        bench.fifo_reports([every])
        await bench.cycles(3)
        req = await bench.read(global_addr(G_FIFO_CORR))
        assert req.rdata == COUNTER_MAX
        await bench.dump_and_check()

    await bench.guarded(body(), 5000)


@cocotb.test()
async def test_data_store_counters(dut):
    """GS_PARITY (0x70) and DATA_ECC (0x78, corrected accumulator words in
    [31:0], uncorrectable ones in [63:32]): reset 0, one count per pulse,
    pulses of all three inputs in one cycle and back to back, reads next to
    pulses; no fault IRQ bit is raised (the aborts report through the
    channel's ERROR IRQ); read-only; the other counters do not move."""
    bench = await started(dut, 29)
    rng = bench.rng

    async def body():
        await bench.write(global_addr(G_FAULT_ENABLE), 7)
        for offset in (G_GS_PARITY, G_DATA_ECC):
            req = await bench.read(global_addr(offset))
            assert req.kind == "ack" and req.rdata == 0, f"{GLOBAL_NAME[offset]} at reset"
        # Each input alone, read back after each, counted from the spec.
        parity = corr = uncorr = 0
        for triple in ((1, 0, 0), (0, 1, 0), (0, 0, 1), (1, 1, 1), (0, 1, 1)):
            bench.data_pulses([triple])
            await bench.cycles(3)
            parity, corr, uncorr = parity + triple[0], corr + triple[1], uncorr + triple[2]
            req = await bench.read(global_addr(G_GS_PARITY))
            assert req.rdata == parity, f"GS_PARITY {req.rdata}, expected {parity}"
            req = await bench.read(global_addr(G_DATA_ECC))
            assert req.rdata == corr | uncorr << 32, f"DATA_ECC 0x{req.rdata:x}"
            assert int(dut.irq_fault_o.value) == 0, "a data store event raised irq_fault_o"
        # Back to back on every cycle, then random streams with reads.
        bench.data_pulses([(1, 1, 1)] * 7)
        await bench.cycles(10)
        parity, corr, uncorr = parity + 7, corr + 7, uncorr + 7
        req = await bench.read(global_addr(G_DATA_ECC))
        assert req.rdata == corr | uncorr << 32, f"DATA_ECC 0x{req.rdata:x}"
        for _ in range(60):
            bench.data_pulses([tuple(rng.getrandbits(1) for _ in range(3))
                               for _ in range(rng.randint(1, 6))])
            for _ in range(rng.randint(0, 3)):
                bench.submit(False, global_addr(rng.choice((G_GS_PARITY, G_DATA_ECC))),
                             gap=rng.choice((0, 0, 1)))
            await bench.cycles(rng.randint(1, 8))
        await bench.drain()
        await bench.cycles(3)
        model = bench.model
        assert model.gs_parity > parity and model.acc_corr > corr and model.acc_uncorr > uncorr
        req = await bench.read(global_addr(G_FAULT_STATUS))
        assert req.rdata == 0, f"FAULT_IRQ_STATUS 0x{req.rdata:x} after data store events"
        # Read-only: a write gets ERR and changes nothing.
        for offset in (G_GS_PARITY, G_DATA_ECC):
            for value in (0, WORD_MASK):
                req = await bench.write(global_addr(offset), value)
                assert req.kind == "err", f"a write to {GLOBAL_NAME[offset]} must get ERR"
        for offset in (G_ECC_CORR, G_ECC_UNCORR, G_FIX_STATUS, G_TMR_MISMATCH, G_FIFO_CORR):
            req = await bench.read(global_addr(offset))
            assert req.rdata == 0, f"{GLOBAL_NAME[offset]} moved with data store events"
        await bench.dump_and_check()

    await bench.guarded(body(), 20000)


@cocotb.test()
async def test_store_busy_stall(dut):
    """The command store's busy flag (its port writes a buffered push) holds
    STALL high in that cycle, whatever else is going on: the monitor requires
    STALL in every busy cycle, no request is accepted while it is high, and
    register traffic around busy cycles keeps its responses and order."""
    bench = await started(dut, 31)
    rng = bench.rng

    async def body():
        busy_cycles = 0
        for _ in range(40):
            for _ in range(rng.randint(1, 4)):
                bench.submit(rng.random() < 0.5, chan_addr(rng.randrange(bench.cfg.channels),
                                                           rng.choice((IRQ_ENABLE, RD_WINDOW))),
                             rng.getrandbits(64), gap=rng.choice((0, 0, 1)))
            for _ in range(rng.randint(1, 3)):
                await RisingEdge(dut.clk_i)
                busy = int(rng.random() < 0.5)
                dut.store_fe_busy_i.value = busy
                busy_cycles += busy
            await RisingEdge(dut.clk_i)
            dut.store_fe_busy_i.value = 0
        await bench.drain()
        assert busy_cycles >= 20, f"only {busy_cycles} busy cycles"
        await bench.dump_and_check()

    await bench.guarded(body(), 20000)
