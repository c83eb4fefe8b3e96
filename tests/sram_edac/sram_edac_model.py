"""Reference model of sram_edac, written from the block's specification.

It is transactional: memory requests take effect in bus order at acceptance
(the controller keeps bus order at the pins, and the tests change the
configuration only while the memory port is idle), register accesses at
acceptance, scrub reads when the bench sees them at the pins. It predicts
every response (ACK/ERR and data), the SRAM contents as codewords, the
counters, logs, LOG_STATUS, IRQ status and both interrupt outputs, the
diagnostics and the scrubber's position and passes. The performance figures
of the specification are given as formulas (`timing_figures`).
"""

M32 = 0xFFFF_FFFF

# --- the (39,32) Hsiao code ---------------------------------------------------
# Data bit i has the i-th weight-3 value of seven bits in ascending order as
# its parity-check column; check bit j has the column 1 << j.
COLUMNS = [v for v in range(128) if bin(v).count("1") == 3][:32]
SYNDROME_BIT = {col: i for i, col in enumerate(COLUMNS)}
SYNDROME_BIT.update({1 << j: 32 + j for j in range(7)})

CLEAN, CORR, UNCORR = "clean", "corr", "uncorr"


def check_bits(data):
    """check[j] is the XOR of the data bits whose column has bit j set."""
    check = 0
    for i in range(32):
        if data >> i & 1:
            check ^= COLUMNS[i]
    return check


def encode(data):
    """Codeword: bits 31:0 data, 38:32 check bits."""
    data &= M32
    return data | check_bits(data) << 32


def syndrome(codeword):
    return (codeword >> 32 & 0x7F) ^ check_bits(codeword & M32)


def decode(codeword):
    """(status, corrected codeword, syndrome)."""
    syn = syndrome(codeword)
    if syn == 0:
        return CLEAN, codeword, 0
    if syn in SYNDROME_BIT:
        return CORR, codeword ^ (1 << SYNDROME_BIT[syn]), syn
    return UNCORR, codeword, syn


# --- register map ---------------------------------------------------------------
ID, PARAMS, CTRL, TIMING = 0x00, 0x04, 0x08, 0x0C
SCRUB_INTERVAL, SCRUB_START, SCRUB_END, SCRUB_STATUS, SCRUB_PASSES = 0x10, 0x14, 0x18, 0x1C, 0x20
ERR_COUNT, FIRST_ERR_ADDR, FIRST_ERR_INFO, LAST_ERR_ADDR, LAST_ERR_INFO = 0x24, 0x28, 0x2C, 0x30, 0x34
LOG_STATUS, LOG_CLEAR, IRQ_STATUS, IRQ_ENABLE = 0x38, 0x3C, 0x40, 0x44
DIAG_CTRL, DIAG_XOR_DATA, DIAG_XOR_CB, DIAG_CB_OVR, DIAG_LAST_CB = 0x48, 0x4C, 0x50, 0x54, 0x58
WP_CTRL, WP0_START, WP0_END, WP1_START, WP1_END, WP_LOG, WP_LAST = (
    0x5C, 0x60, 0x64, 0x68, 0x6C, 0x70, 0x74)
TMR_MISMATCH = 0x78
LAST_OFFSET = 0x78

READ_ONLY = {ID, PARAMS, SCRUB_STATUS, SCRUB_PASSES, ERR_COUNT, FIRST_ERR_ADDR, FIRST_ERR_INFO,
             LAST_ERR_ADDR, LAST_ERR_INFO, LOG_STATUS, DIAG_LAST_CB, WP_LOG, WP_LAST, TMR_MISMATCH}
REG_NAMES = {
    ID: "ID", PARAMS: "PARAMS", CTRL: "CTRL", TIMING: "TIMING", SCRUB_INTERVAL: "SCRUB_INTERVAL",
    SCRUB_START: "SCRUB_START", SCRUB_END: "SCRUB_END", SCRUB_STATUS: "SCRUB_STATUS",
    SCRUB_PASSES: "SCRUB_PASSES", ERR_COUNT: "ERR_COUNT", FIRST_ERR_ADDR: "FIRST_ERR_ADDR",
    FIRST_ERR_INFO: "FIRST_ERR_INFO", LAST_ERR_ADDR: "LAST_ERR_ADDR",
    LAST_ERR_INFO: "LAST_ERR_INFO", LOG_STATUS: "LOG_STATUS", LOG_CLEAR: "LOG_CLEAR",
    IRQ_STATUS: "IRQ_STATUS", IRQ_ENABLE: "IRQ_ENABLE", DIAG_CTRL: "DIAG_CTRL",
    DIAG_XOR_DATA: "DIAG_XOR_DATA", DIAG_XOR_CB: "DIAG_XOR_CB", DIAG_CB_OVR: "DIAG_CB_OVR",
    DIAG_LAST_CB: "DIAG_LAST_CB", WP_CTRL: "WP_CTRL", WP0_START: "WP0_START",
    WP0_END: "WP0_END", WP1_START: "WP1_START", WP1_END: "WP1_END", WP_LOG: "WP_LOG",
    WP_LAST: "WP_LAST", TMR_MISMATCH: "TMR_MISMATCH",
}

ID_VALUE = 0x5345_4443
VERSION = 0x0100
TIMING_MASK = 0x777FF7
IRQ_CORR, IRQ_UNCORR, IRQ_WPROT = 1, 2, 4
SRC_BUS, SRC_RMW, SRC_SCRUB = 0, 1, 2

TIMING_FIELDS = (("setup", 0, 3), ("rdwait", 4, 4), ("wrwidth", 8, 4), ("hold", 12, 3),
                 ("ta_rw", 16, 3), ("ta_bank", 20, 3))
RESET_TIMING = {"setup": 7, "rdwait": 15, "wrwidth": 15, "hold": 7, "ta_rw": 7, "ta_bank": 7}
MIN_TIMING = {"setup": 1, "rdwait": 0, "wrwidth": 1, "hold": 0, "ta_rw": 0, "ta_bank": 0}


def timing_word(timing):
    word = 0
    for name, lsb, width in TIMING_FIELDS:
        word |= (timing[name] & ((1 << width) - 1)) << lsb
    return word


def timing_fields(word):
    return {name: word >> lsb & ((1 << width) - 1) for name, lsb, width in TIMING_FIELDS}


def timing_figures(t):
    """The specification's pin-operation lengths, wait states, scrubber
    bounds and targets."""
    t_rd = t["setup"] + 1 + t["rdwait"] + t["hold"]
    t_wr = t["setup"] + t["wrwidth"] + t["hold"]
    t_rmw = t_rd + 1 + t["ta_rw"] + t_wr
    t_scrub = t_rmw
    turnaround = max(t["ta_rw"], t["ta_bank"])
    waits = (t["setup"] - 1) + t["rdwait"] + t["hold"]
    read_design = 3 + t["setup"] + t["rdwait"]
    # A due scrub read starts within W: the previous scrub read (at HOLD = 0
    # after the write-back that parked it), the waiting queue head with its
    # write-back, TA_BANK before each scrub read.
    w = t_scrub + t_rmw + 2 * t["ta_bank"] + turnaround + 1
    if t["hold"] == 0:
        w += 1 + t["ta_rw"] + t_wr
    return {
        "t_rd": t_rd, "t_wr": t_wr, "t_rmw": t_rmw, "t_scrub": t_scrub, "waits": waits,
        "turnaround": turnaround, "w": w,
        "read_target": 5 + waits, "read_design": read_design,
        "b2b_target": 2 + waits, "b2b_design": t_rd,
        # WBUF_DEPTH = 1 (a known miss): the next read is accepted when the
        # previous one is answered and starts once the pins are free.
        "b2b_depth1": max(t_rd, read_design),
        "partial_design": t_rd + 1 + t["ta_rw"] + t_wr + 1,
        "partial_holds": 2 * t["hold"] + t["wrwidth"] + t["ta_rw"] <= 5 + t["rdwait"],
    }


def response_bound(t, wbuf_depth):
    """Cycles from a memory request's acceptance to its ACK or ERR, at any
    SCRUB_INTERVAL: for it and each request ahead (and the operation in
    progress), a bus operation with its write-back and one scrub operation,
    each after a turnaround."""
    fig = timing_figures(t)
    return (wbuf_depth + 1) * (fig["t_rmw"] + fig["t_scrub"] + 2 * fig["turnaround"])


def merge(data, new, sel):
    for byte in range(4):
        if sel >> byte & 1:
            mask = 0xFF << (8 * byte)
            data = (data & ~mask) | (new & mask)
    return data & M32


class EdacModel:
    """sram_edac at one parameter set."""

    def __init__(self, addr_w=19, banks=2, wbuf_depth=2):
        self.addr_w = addr_w
        self.banks = banks
        self.wbuf_depth = wbuf_depth
        self.addr_mask = (1 << (addr_w + 2)) - 1
        self.mem = {}          # word address (with bank field) -> codeword
        self.reset()

    # -- state -------------------------------------------------------------------
    def reset(self):
        """Register state after reset; the SRAM keeps its contents."""
        self.ctrl = 0x3
        self.timing = dict(RESET_TIMING)
        self.scrub_interval = 4096
        self.scrub_start = 0
        self.scrub_end = self.banks * (1 << self.addr_w) - 1
        self.scrub_enabled = False
        self.scrub_next = 0
        self.scrub_range_end = self.scrub_end
        self.scrub_passes = 0
        self.corr_cnt = 0
        self.uncorr_cnt = 0
        self.first_err = None          # (addr, info)
        self.last_err = None
        self.log_status = 0
        self.irq_status = 0
        self.irq_enable = 0x6
        self.xor_arm = False
        self.ovr_arm = False
        self.xor_data = 0
        self.xor_cb = 0
        self.cb_ovr = 0
        self.last_cb = 0
        self.last_syn = 0
        self.wp_ctrl = 0
        self.wp = [[0, 0], [0, 0]]
        self.wp_log = 0
        self.wp_last = 0
        self.tmr_mismatch = 0          # cycles with a voter disagreement

    @property
    def wb_en(self):
        return bool(self.ctrl & 1)

    @property
    def uncorr_err(self):
        return bool(self.ctrl & 2)

    def params_word(self):
        return self.addr_w | self.banks << 8 | self.wbuf_depth << 12 | VERSION << 16

    def irq_outputs(self):
        active = self.irq_status & self.irq_enable
        return int(bool(active & IRQ_CORR)), int(bool(active & (IRQ_UNCORR | IRQ_WPROT)))

    def mapped(self, adr):
        return (adr >> self.addr_w) < self.banks

    def protected(self, adr):
        return any(self.wp_ctrl >> n & 1 and self.wp[n][0] <= adr <= self.wp[n][1] for n in (0, 1))

    # -- logging -----------------------------------------------------------------
    def _count(self, name):
        value = getattr(self, name)
        if value < 0xFFFF:
            value += 1
            setattr(self, name, value)
            if value == 0xFFFF:
                self.log_status |= 8

    def log_error(self, adr, syn, source, uncorrectable):
        self._count("uncorr_cnt" if uncorrectable else "corr_cnt")
        self.log_status |= 2 if uncorrectable else 1
        self.irq_status |= IRQ_UNCORR if uncorrectable else IRQ_CORR
        info = syn | source << 8 | int(uncorrectable) << 12 | 1 << 31
        if self.first_err is None:
            self.first_err = (adr, info)
        self.last_err = (adr, info)

    def log_clear(self):
        self.corr_cnt = self.uncorr_cnt = 0
        self.first_err = self.last_err = None
        self.log_status = 0
        self.wp_log = 0
        self.wp_last = 0

    # -- memory port -------------------------------------------------------------
    def _stored(self, adr):
        if adr not in self.mem:
            raise KeyError(f"model: read of word 0x{adr:x}, never written")
        return self.mem[adr]

    def _bus_write(self, adr, data):
        """A bus write reaching the pins: the diagnostics apply."""
        codeword = encode(data)
        if self.ovr_arm:
            codeword = (codeword & M32) | self.cb_ovr << 32
            self.ovr_arm = False
        if self.xor_arm:
            codeword ^= self.xor_data | self.xor_cb << 32
            self.xor_arm = False
        self.mem[adr] = codeword

    def mem_request(self, we, adr, dat=0, sel=0xF):
        """One accepted memory-port request: ('ack'|'err', data on the bus)."""
        adr &= self.addr_mask
        if not self.mapped(adr):
            return "err", 0
        if we:
            if self.protected(adr):
                if self.wp_log < 0xFFFF:
                    self.wp_log += 1
                    if self.wp_log == 0xFFFF:
                        self.log_status |= 8
                self.wp_last = adr
                self.log_status |= 4
                self.irq_status |= IRQ_WPROT
                return "err", 0
            if sel == 0:
                return "ack", 0
            if sel == 0xF:
                self._bus_write(adr, dat)
                return "ack", 0
            stored = self._stored(adr)
            status, fixed, syn = decode(stored)
            self.last_cb, self.last_syn = stored >> 32, syn
            if status == UNCORR:
                self.log_error(adr, syn, SRC_RMW, True)
                return "err", 0
            if status == CORR:
                self.log_error(adr, syn, SRC_RMW, False)
            self._bus_write(adr, merge(fixed & M32, dat, sel))
            return "ack", 0
        stored = self._stored(adr)
        status, fixed, syn = decode(stored)
        self.last_cb, self.last_syn = stored >> 32, syn
        if status == CLEAN:
            return "ack", stored & M32
        if status == CORR:
            self.log_error(adr, syn, SRC_BUS, False)
            if self.wb_en:
                self.mem[adr] = fixed
            return "ack", fixed & M32
        self.log_error(adr, syn, SRC_BUS, True)
        if self.uncorr_err:
            return "err", 0
        return "ack", stored & M32

    # -- scrubber ----------------------------------------------------------------
    def scrub_enable(self, on):
        if on and not self.scrub_enabled:
            self.scrub_next = self.scrub_start
            self.scrub_range_end = self.scrub_end
        self.scrub_enabled = on
        if not on:
            self.scrub_next = self.scrub_start

    def scrub_read(self, adr):
        """A scrub read seen at the pins; returns what the model expected."""
        expected = self.scrub_next
        status, fixed, syn = decode(self._stored(adr))
        if status == CORR:
            self.log_error(adr, syn, SRC_SCRUB, False)
            if self.wb_en:
                self.mem[adr] = fixed
        elif status == UNCORR:
            self.log_error(adr, syn, SRC_SCRUB, True)
        if adr == self.scrub_range_end or self.scrub_start > self.scrub_range_end:
            self.scrub_next = self.scrub_start
            self.scrub_range_end = self.scrub_end
            self.scrub_passes = min(self.scrub_passes + 1, M32)
        else:
            self.scrub_next = adr + 1
        self._follow_scrub_range()
        return expected, status

    def _follow_scrub_range(self):
        if not self.scrub_enabled:
            self.scrub_next = self.scrub_start
            self.scrub_range_end = self.scrub_end

    # -- register port -----------------------------------------------------------
    def reg_value(self, offset):
        first = self.first_err or (0, 0)
        last = self.last_err or (0, 0)
        values = {
            ID: ID_VALUE, PARAMS: self.params_word(), CTRL: self.ctrl,
            TIMING: timing_word(self.timing), SCRUB_INTERVAL: self.scrub_interval,
            SCRUB_START: self.scrub_start, SCRUB_END: self.scrub_end,
            SCRUB_STATUS: self.scrub_next, SCRUB_PASSES: self.scrub_passes,
            ERR_COUNT: self.corr_cnt | self.uncorr_cnt << 16,
            FIRST_ERR_ADDR: first[0], FIRST_ERR_INFO: first[1],
            LAST_ERR_ADDR: last[0], LAST_ERR_INFO: last[1],
            LOG_STATUS: self.log_status, LOG_CLEAR: 0, IRQ_STATUS: self.irq_status,
            IRQ_ENABLE: self.irq_enable, DIAG_CTRL: int(self.xor_arm) | int(self.ovr_arm) << 1,
            DIAG_XOR_DATA: self.xor_data, DIAG_XOR_CB: self.xor_cb, DIAG_CB_OVR: self.cb_ovr,
            DIAG_LAST_CB: self.last_cb | self.last_syn << 8, WP_CTRL: self.wp_ctrl,
            WP0_START: self.wp[0][0], WP0_END: self.wp[0][1],
            WP1_START: self.wp[1][0], WP1_END: self.wp[1][1],
            WP_LOG: self.wp_log, WP_LAST: self.wp_last, TMR_MISMATCH: self.tmr_mismatch,
        }
        return values[offset]

    def reg_request(self, we, adr, dat=0, sel=0xF):
        """One accepted register-port request: ('ack'|'err', data)."""
        if sel != 0xF or adr & 3 or adr > LAST_OFFSET:
            return "err", 0
        if not we:
            return "ack", self.reg_value(adr)
        if adr in READ_ONLY:
            return "err", 0
        dat &= M32
        if adr == CTRL:
            self.ctrl = dat & 7
            self.scrub_enable(bool(dat & 4))
        elif adr == TIMING:
            fields = timing_fields(dat)
            if fields["setup"] == 0 or fields["wrwidth"] == 0:
                return "err", 0
            self.timing = fields
        elif adr == SCRUB_INTERVAL:
            if dat & 0xFFFF < 16:
                return "err", 0
            self.scrub_interval = dat & 0xFFFF
        elif adr in (SCRUB_START, SCRUB_END):
            value = dat & self.addr_mask
            if not self.mapped(value):
                return "err", 0
            if adr == SCRUB_START:
                self.scrub_start = value
            else:
                self.scrub_end = value
            self._follow_scrub_range()
        elif adr == LOG_CLEAR:
            if dat & 1:
                self.log_clear()
        elif adr == IRQ_STATUS:
            self.irq_status &= ~dat & 7
        elif adr == IRQ_ENABLE:
            self.irq_enable = dat & 7
        elif adr == DIAG_CTRL:
            self.xor_arm = bool(dat & 1)
            self.ovr_arm = bool(dat & 2)
        elif adr == DIAG_XOR_DATA:
            self.xor_data = dat
        elif adr == DIAG_XOR_CB:
            self.xor_cb = dat & 0x7F
        elif adr == DIAG_CB_OVR:
            self.cb_ovr = dat & 0x7F
        elif adr == WP_CTRL:
            self.wp_ctrl = dat & 3
        elif adr in (WP0_START, WP0_END, WP1_START, WP1_END):
            index = (adr - WP0_START) // 4
            self.wp[index // 2][index % 2] = dat & self.addr_mask
        return "ack", 0
