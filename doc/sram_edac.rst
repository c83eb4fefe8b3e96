=================================================
sram_edac: EDAC controller for the external SRAM
=================================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

``sram_edac`` is a companion block of iron-vector for the same payload: a
controller for the payload's external asynchronous SRAM, with a (39,32) Hsiao
SECDED code on every word, a posted write buffer, atomic read-modify-write for
partial writes, a background scrubber, an error log, diagnostics for software
that tests its own EDAC handling, and two write-protected ranges. It is usable
alone: its own top level, file lists, bound checkers, tests and flow settings.
It shares only two primitives with the engine, the TMR register
(``iv_tmr_reg``) and the reset synchronizer (``iv_reset_sync``), which its
file list names directly.

One clock ``clk_i`` (75 MHz, 13.33 ns), one active-low reset ``rst_ni``
(asserted asynchronously, released through ``iv_reset_sync``). The pads are
outside the block: data and check bits have separate out, in and
output-enable ports, every output comes from a flop and every input is
captured in a flop before any logic uses it.

::

      memory port (WB B4 pipelined, 32-bit, SEL)      register port (WB B4 pipelined, 32-bit)
                    |                                               |
        +-----------v------------+                   +--------------v-------------+
        | sram_edac_mem_port     |                   | sram_edac_regs             |
        | decode, protection,    |<------------------| timing, control (TMR),     |
        | in-order request queue |   config          | log, diagnostics, IRQs     |
        | (posted write buffer)  |                   +--------------^-------------+
        +-----------+------------+                                  | events
                    | next operation                                |
        +-----------v------------+     +----------------------+     |
        | sram_edac_seq (TMR FSM)|<----| sram_edac_scrub      |     |
        | pin sequencing, ECC,   |     | interval, range, pass|     |
        | write-back, RMW merge  |-----+----------------------+-----+
        +-----------+------------+
                    | flopped pins          captured inputs
                    v                              ^
      sram_addr_o, sram_ce_n_o[BANKS], sram_oe_n_o, sram_we_n_o,
      sram_dq_o/_i/_oe_o (32), sram_cb_o/_i/_oe_o (7)

2. Parameters
=============

==========  =======  ==========  ==============================================
parameter   default  supported   meaning
==========  =======  ==========  ==============================================
ADDR_W      19       10 to 24    word address bits of one bank (pins)
BANKS       2        1 to 4      banks, one chip select each
WBUF_DEPTH  2        1 to 4      entries of the in-order request queue, which is
                                 also the posted write buffer
==========  =======  ==========  ==============================================

An unsupported value stops elaboration with ``$error``. The memory port's word
address is ``{bank[1:0], word[ADDR_W-1:0]}`` (ADDR_W + 2 bits for every
BANKS); an address whose bank field is BANKS or more is unmapped.

3. Ports
========

================================  ======  ==========================================
port                              dir     meaning
================================  ======  ==========================================
``clk_i``, ``rst_ni``             in      clock; asynchronous active-low reset
``mem_cyc_i``, ``mem_stb_i``,     in      memory port, Wishbone B4 pipelined slave;
``mem_we_i``,                             ``mem_adr_i`` is a word address
``mem_adr_i[ADDR_W+1:0]``,                (ADDR_W + 2 bits)
``mem_dat_i[31:0]``,
``mem_sel_i[3:0]``
``mem_dat_o[31:0]``,              out     read data, responses, stall
``mem_ack_o``, ``mem_err_o``,
``mem_stall_o``
``reg_cyc_i``, ``reg_stb_i``,     in      register port, Wishbone B4 pipelined
``reg_we_i``,                             slave; byte address, 32-bit registers
``reg_adr_i[7:0]``,
``reg_dat_i[31:0]``,
``reg_sel_i[3:0]``
``reg_dat_o[31:0]``,              out
``reg_ack_o``, ``reg_err_o``,
``reg_stall_o``
``sram_addr_o[ADDR_W-1:0]``       out     SRAM word address
``sram_ce_n_o[BANKS-1:0]``        out     chip select per bank, active low
``sram_oe_n_o``, ``sram_we_n_o``  out     output enable, write enable, active low
``sram_dq_o[31:0]``,              out     data to the pads and its output enable
``sram_dq_oe_o``
``sram_dq_i[31:0]``               in      data from the pads
``sram_cb_o[6:0]``,               out     check bits to the pads, output enable
``sram_cb_oe_o``
``sram_cb_i[6:0]``                in      check bits from the pads
``irq_corr_o``                    out     correctable-error interrupt
``irq_uncorr_o``                  out     uncorrectable-error and violation interrupt
================================  ======  ==========================================

During reset every pin output is inactive. ``oe_n`` and ``we_n`` rise and
both output enables fall on the asynchronous reset; the address, chip selects,
data and check bits keep their values (unknown after power-up) until the next
clock edge, which clears them: chip selects high, address and data zero. The
synchronized reset is still low at that edge however short the reset, and
the strobes are already high.

4. The code
===========

Hsiao (39,32): codeword bits 31:0 are data, 38:32 the seven check bits. Data
bit i has the parity-check column ``SeHsiaoColumns[i]`` (``sram_edac_pkg``):
the first 32 weight-3 values of seven bits in ascending order (7, 11, 13, 14,
19, ...); check bit j has the column 1 << j. ``check[j]`` is the XOR of the data
bits whose column has bit j set. The syndrome is the stored check bits XOR
the check bits recomputed from the stored data: zero is clean, a value equal
to a column corrects that bit (data or check), any other value is
uncorrectable (every double error, since each column has odd weight). The
all-zero word is a codeword. Power-up contents of the SRAM are not:
software writes the memory before it reads or scrubs it.

5. Operations
=============

Memory port
-----------

Requests are accepted when ``CYC & STB & !STALL`` and answered in request
order, exactly one ACK or ERR each. Accepted requests enter the *request
queue* (WBUF_DEPTH entries) and reach the pins in bus order; ``mem_stall_o``
is high while the queue is full. Decode at acceptance:

===========================================  ===============================================
request                                      handling
===========================================  ===============================================
bank field >= BANKS                          ERR_O, nothing queued for the pins
write inside an enabled protected range      ERR_O, nothing written; logged in WP_LOG and
                                             WP_LAST, IRQ_STATUS.WPROT
read (any SEL)                               whole word read, corrected, returned
write, SEL = 0xF                             posted: queued, ACK at once (below)
write, SEL = 0x0                             ACK, nothing written
write, other SEL                             read-modify-write: not posted; ACK (or ERR)
                                             once the write is done
===========================================  ===============================================

A *posted write* is acknowledged in the cycle after its acceptance when no
earlier request in the queue is still unanswered (responses stay in order);
otherwise in the cycle after the earlier response. Its write reaches the pins
later, in order. A read behind buffered writes waits until they have reached
the pins, so a read of a buffered address always returns the buffered data
from the SRAM and the pins see the bus order.

Read. The word is read, decoded and corrected. Clean: ACK with the data.
Correctable: ACK with the corrected data; the error is counted and logged and,
with ``CTRL.WB_EN`` (reset 1), the corrected codeword is written back as the
very next pin operation (before any other queued write reaches the pins, so
a stale correction can never overwrite newer data). Uncorrectable: counted,
logged, ``IRQ_STATUS.UNCORR`` set, no write-back; with ``CTRL.UNCORR_ERR``
(reset 1) the bus gets ERR_O, without it ACK with the raw data bits as read.

Read-modify-write (partial SEL). Atomic: read, decode, merge the selected
bytes into the corrected word, re-encode, write, then answer. A correctable
read is counted and logged (source RMW) and the merged word carries the
correction. If the read is uncorrectable nothing is written, the error is
counted and logged, ``IRQ_STATUS.UNCORR`` is set and the bus gets ERR_O
whatever ``CTRL.UNCORR_ERR`` says.

Error policy
------------

======================  ==================  ========================  ================  =========
event                   bus response        pins                      log, counter      IRQ
======================  ==================  ========================  ================  =========
read, clean             ACK, data           read                      --                --
read, correctable       ACK, corrected      read, write-back (WB_EN)  CORR_CNT, log     CORR
read, uncorrectable     ERR (UNCORR_ERR=1)  read                      UNCORR_CNT, log   UNCORR
                        or ACK, raw data
RMW, correctable        ACK                 read, merged write        CORR_CNT, log     CORR
RMW, uncorrectable      ERR                 read only                 UNCORR_CNT, log   UNCORR
scrub, correctable      --                  read, write-back (WB_EN)  CORR_CNT, log     CORR
scrub, uncorrectable    --                  read only                 UNCORR_CNT, log   UNCORR
write in a protected    ERR                 none                      WP_LOG, WP_LAST   WPROT
range
unmapped bank           ERR                 none                      --                --
======================  ==================  ========================  ================  =========

Scrubber
--------

With ``CTRL.SCRUB_EN`` (reset 0: the SRAM powers up with random contents)
the scrubber reads one word every ``SCRUB_INTERVAL`` cycles, walking
``SCRUB_START`` to ``SCRUB_END`` (word addresses with the bank field,
inclusive) and wrapping; each wrap completes a pass and increments
``SCRUB_PASSES``. The interval is counted from when a read falls due, not
from when it is served. A due scrub read is taken at the next operation
boundary, ahead of queued bus requests, except right after a scrub read:
then a waiting bus request goes first (pin sequencer, below). A read that
falls due while the previous one still waits to be taken is merged into it
and not made up, so an interval shorter than a scrub read's wait gives fewer
reads than one per interval. A correctable result is written back at once
(with WB_EN) exactly as for a bus read. Bus requests therefore yield to at
most one scrub operation between two requests taken from the queue, and the
scrubber yields to the bus otherwise.

With the pin-operation lengths of section 6 (``T_RD``, ``T_WR``, ``T_RMW``,
``T_SCRUB``) and ``TA = max(TA_RW, TA_BANK)``, at any load, TIMING unchanged:

- a bus request is answered within ``(WBUF_DEPTH + 1) x (T_RMW + T_SCRUB +
  2 TA)`` cycles of its acceptance, at any ``SCRUB_INTERVAL``: the operation
  in progress, each request ahead of it and the request itself take at most
  a bus operation with its write-back (``T_RMW``) and one scrub operation,
  each after a turnaround;
- a due scrub read starts (its setup begins) within ``W = T_SCRUB + T_RMW +
  2 TA_BANK + TA + 1`` cycles of falling due, plus ``1 + TA_RW + T_WR`` at
  HOLD = 0 (a merged read counts from the first due time). At worst it falls
  due as the previous one is taken; that one runs (at HOLD = 0 after the
  write-back of the bus read before it, which parks it), then the waiting
  queue head with its write-back after a turnaround, then the decision
  cycle, with ``TA_BANK`` before each scrub read;
- with ``SCRUB_INTERVAL >= W + T_SCRUB``, a read never falls due before the
  previous one is done and none is merged, so a range of N words is scrubbed
  within ``(N - 1) x SCRUB_INTERVAL + W + T_SCRUB`` cycles of its first read
  falling due, at most ``N x SCRUB_INTERVAL``. (At the minimum timing W is
  14, so N = 64 and SCRUB_INTERVAL = 32 take at most 2,016 + 14 + 5 = 2,035
  cycles.)

``SCRUB_INTERVAL`` accepts 16 to 65,535 (reset 4,096); smaller values get
ERR_O. Changes of the range take effect at the next wrap; the next address
reads back in SCRUB_STATUS.

Write protection
----------------

Two ranges, ``WPn_START`` to ``WPn_END`` (word addresses with the bank field,
inclusive), each enabled by ``WP_CTRL.ENn`` (reset 0). A write (posted or
partial) whose address falls inside an enabled range gets ERR_O, writes
nothing and is logged. Reads are not protected.

Diagnostics
-----------

- *One-shot XOR mask.* Writing ``DIAG_CTRL.XOR_ARM`` arms it; the next bus
  write to reach the pins (posted or RMW; not a write-back or scrub write)
  stores ``data XOR DIAG_XOR_DATA`` and ``check XOR DIAG_XOR_CB``, then
  XOR_ARM clears. Software plants single or double errors this way.
- *Check-bit override.* ``DIAG_CTRL.OVR_ARM``: the next bus write stores
  ``DIAG_CB_OVR`` as its check bits instead of the computed ones (the XOR
  mask, if also armed, applies after it), then OVR_ARM clears.
- *Raw readback.* ``DIAG_LAST_CB`` holds the check bits captured from the pins
  by the last bus read or RMW read, and that read's syndrome.

Reset in operation
------------------

Reset clears the request queue and all state. Posted writes that have not
reached the pins are lost although they were acknowledged. A write cut by
reset ends as an operation does, strobe first: ``we_n`` rises on the
asynchronous reset with the address and chip select unchanged, and they are
cleared only at the next clock edge. The data and check bits are released
with the strobe (their output enables are on the asynchronous reset too), so
the cut write has no data hold. The SRAM sees a short write to the addressed
word and to no other: that one word may be undefined, since the cut strobe
and data may miss the SRAM's write pulse width, data setup and data hold. A
read cut by reset ends the same way with ``oe_n``; the next write still waits
TA_RW. With more than one bank the next access also waits TA_BANK, since the
cut read may have been on any bank. Software that resets the controller
treats posted writes as lost.

6. Pin timing
=============

The timing registers count clock cycles and reset to their slowest values.
A pin operation is one of: read, write, read-modify-write, scrub read (with
its write-back). Every pin output changes only at a clock edge (and on the
asynchronous reset, section 3); the address and chip select change only when
neither strobe is low (at HOLD = 0, at the edge at which the strobe rises);
``oe_n`` and ``we_n`` are never low together; two chip selects are never low
together; ``sram_dq_oe_o``/``sram_cb_oe_o`` are high only from a write's
setup to the end of its hold, never while ``oe_n`` is low.

==========  ========  =====  ======  ==================================================
field       register  range  reset   meaning
==========  ========  =====  ======  ==================================================
SETUP       TIMING    1-7    7       cycles address and chip select lead the strobe
RDWAIT      TIMING    0-15   15      read wait states: ``oe_n`` low for 1 + RDWAIT
WRWIDTH     TIMING    1-15   15      ``we_n`` low for WRWIDTH cycles
HOLD        TIMING    0-7    7       cycles address, chip select (and write data)
                                     stay after the strobe rises
TA_RW       TIMING    0-7    7       idle cycles between a read's strobe (plus hold)
                                     and the next write's data drive
TA_BANK     TIMING    0-7    7       idle cycles, all chip selects high, between
                                     operations on different banks
==========  ========  =====  ======  ==================================================

A write of SETUP = 0 or WRWIDTH = 0 gets ERR_O and changes nothing. New values
apply from the next pin operation.

Read (SETUP = 2, RDWAIT = 1, HOLD = 1); the data is captured at the clock edge
that ends the last strobe cycle::

   clk      _|^|_|^|_|^|_|^|_|^|_|^|_
   addr     ==X=A=====================X==
   ce_n[b]  ^^\_______________________/^^
   oe_n     ^^^^^^^^^^\_________/^^^^^^^^
   dq_i     ------------<  D  >---------
            |<-SETUP->|<-1+RDW->|<HOLD>|
                               ^ capture

Write (SETUP = 1, WRWIDTH = 2, HOLD = 1); data and check bits are driven from
the start of setup to the end of hold, so they are stable for SETUP + WRWIDTH
cycles before ``we_n`` rises and HOLD cycles after it::

   clk      _|^|_|^|_|^|_|^|_|^|_
   addr     ==X=A=============X==
   ce_n[b]  ^^\_______________/^^
   we_n     ^^^^^^\_______/^^^^^^
   dq_oe    __/^^^^^^^^^^^^^^^\__
   dq_o     ==X=D=============X==
            |SET|<-WRWIDTH->|HOLD|

Turnarounds: after a read, TA_RW idle cycles (nothing driven, ``oe_n`` high)
before a write's setup; between operations on different banks, TA_BANK
cycles with every chip select high. Operations on the same bank follow each
other directly, chip select staying low.

Operation lengths in pin cycles:

=============  ====================================================
``T_RD``       SETUP + 1 + RDWAIT + HOLD
``T_WR``       SETUP + WRWIDTH + HOLD
``T_RMW``      T_RD + 1 (decode and merge) + TA_RW + T_WR
``T_SCRUB``    T_RMW (a scrub read with its write-back)
=============  ====================================================

Performance
-----------

*Wait states* are the cycles a read spends above the minimum setting
(SETUP = 1, RDWAIT = 0, HOLD = 0): ``(SETUP - 1) + RDWAIT + HOLD``. The *read
time* is a read's acceptance-to-ACK latency. With the controller idle and no
scrub read due:

=============================================  ===================  ===========================
figure                                         target               design
=============================================  ===================  ===========================
read: acceptance to ACK                        5 + wait states      3 + SETUP + RDWAIT
                                                                    (4 at the minimum)
back-to-back reads in one bank                 one per              one per T_RD
                                               2 + wait states      = 2 + wait states
                                                                    (WBUF_DEPTH >= 2;
                                                                    see below)
posted write: acceptance to ACK (room in the   1                    1
queue, no earlier response pending)
partial write: acceptance to ACK               2 x (read time) + 2  T_RD + 1 + TA_RW + T_WR + 1
                                                                    (6 at the minimum)
=============================================  ===================  ===========================

Back-to-back reads need a second queue entry: the next read is accepted
while the previous one is at the pins. With WBUF_DEPTH = 1 the next read is
accepted only when the previous one is answered, so reads run one per up to
T_RD + 2 cycles and miss the figure (a known issue, measured by ``make
test``).

The partial-write figure holds whenever ``2 HOLD + WRWIDTH + TA_RW <= 5 +
RDWAIT``, which covers the minimum setting and the settings the tests sweep;
at slower write strobes than reads it does not (the reset setting takes 68
cycles against 52), because the target counts two reads where the operation
is one read and one write.

The read path: at the clock edge that accepts a read into an idle
controller, the pin address and chip-select flops load it, so setup is the
cycle after acceptance; the last strobe
cycle's edge captures the pads; the next cycle decodes and corrects into the
response flops. A read queued behind another starts its setup in the cycle
after the previous strobe (plus hold) ends: the decode of the previous read
overlaps it. If that decode asks for a write-back, the started setup is
abandoned (no strobe has begun) and the write-back goes first.

7. Register map
===============

32-bit registers at byte offsets; ``reg_sel_i`` must be 0xF. An unmapped
offset, a write to a read-only register, a partial SEL or an out-of-range
field value gets ERR_O and changes nothing.

======  ================  ====  =========================================================
offset  register          type  fields
======  ================  ====  =========================================================
0x00    ID                RO    0x53454443 ("SEDC")
0x04    PARAMS            RO    [4:0] ADDR_W; [10:8] BANKS; [14:12] WBUF_DEPTH;
                                [31:16] version 0x0100
0x08    CTRL              RW    [0] WB_EN (reset 1); [1] UNCORR_ERR (reset 1);
                                [2] SCRUB_EN (reset 0)
0x0C    TIMING            RW    [2:0] SETUP; [7:4] RDWAIT; [11:8] WRWIDTH; [14:12] HOLD;
                                [18:16] TA_RW; [22:20] TA_BANK (resets in section 6)
0x10    SCRUB_INTERVAL    RW    [15:0] cycles, 16 to 65,535, reset 4,096
0x14    SCRUB_START       RW    [ADDR_W+1:0] first word, reset 0
0x18    SCRUB_END         RW    [ADDR_W+1:0] last word, reset BANKS x 2^ADDR_W - 1
0x1C    SCRUB_STATUS      RO    [ADDR_W+1:0] next word to scrub
0x20    SCRUB_PASSES      RO    [31:0] completed passes (saturating)
0x24    ERR_COUNT         RO    [15:0] correctable; [31:16] uncorrectable (each
                                saturating at 0xFFFF)
0x28    FIRST_ERR_ADDR    RO    [ADDR_W+1:0] word address of the first error
0x2C    FIRST_ERR_INFO    RO    [6:0] syndrome; [9:8] source (0 bus read, 1 RMW,
                                2 scrub); [12] uncorrectable; [31] valid
0x30    LAST_ERR_ADDR     RO    as FIRST_ERR_ADDR, for the latest error
0x34    LAST_ERR_INFO     RO    as FIRST_ERR_INFO
0x38    LOG_STATUS        RO    sticky: [0] CORR seen; [1] UNCORR seen; [2] WPROT seen;
                                [3] a counter saturated
0x3C    LOG_CLEAR         WO    [0] 1 clears ERR_COUNT, FIRST/LAST, LOG_STATUS, WP_LOG,
                                WP_LAST; reads 0
0x40    IRQ_STATUS        W1C   [0] CORR; [1] UNCORR; [2] WPROT
0x44    IRQ_ENABLE        RW    same bits; reset 0x6
0x48    DIAG_CTRL         RW    [0] XOR_ARM; [1] OVR_ARM: writing 1 arms, 0 disarms;
                                hardware clears each when applied
0x4C    DIAG_XOR_DATA     RW    [31:0] data mask
0x50    DIAG_XOR_CB       RW    [6:0] check-bit mask
0x54    DIAG_CB_OVR       RW    [6:0] check bits stored by the next bus write
0x58    DIAG_LAST_CB      RO    [6:0] raw check bits of the last bus or RMW read;
                                [14:8] its syndrome
0x5C    WP_CTRL           RW    [0] EN0; [1] EN1
0x60    WP0_START         RW    [ADDR_W+1:0]
0x64    WP0_END           RW    [ADDR_W+1:0]
0x68    WP1_START         RW    [ADDR_W+1:0]
0x6C    WP1_END           RW    [ADDR_W+1:0]
0x70    WP_LOG            RO    [15:0] refused writes (saturating)
0x74    WP_LAST           RO    [ADDR_W+1:0] address of the last refused write
0x78    TMR_MISMATCH      RO    [31:0] cycles with a voter disagreement (saturating)
======  ================  ====  =========================================================

``irq_corr_o`` = IRQ_STATUS.CORR & IRQ_ENABLE.CORR; ``irq_uncorr_o`` =
(IRQ_STATUS & IRQ_ENABLE)[2:1] ORed. Both are flops. FIRST_ERR holds the first
error since reset or LOG_CLEAR, LAST_ERR the latest; an error in the cycle of
a LOG_CLEAR write is logged after the clear. Register writes load at the
accepting edge: the sequencer and scrubber act on them from the ACK cycle,
the interrupt outputs from the cycle after; register reads answer in the
cycle after acceptance.

8. Fault tolerance
==================

The timing and enable configuration (TIMING, CTRL, SCRUB_INTERVAL, the scrub
and protection ranges, WP_CTRL) and the pin sequencer's state machine,
operation register and counters, the request queue's pointers and count, and
the scrubber's interval counter and address are held in ``iv_tmr_reg``: a
single upset is voted away and repaired a cycle later, and counted in
TMR_MISMATCH. Data words (request queue payloads, read data) are protected
by the code they carry or are transient; the log registers are plain flops.

9. Verification
===============

Tests (``tests/sram_edac/``) run the block against an asynchronous SRAM model
(``tests/sram_edac/sram_async_model.sv``) that checks, every cycle: no OE/WE
overlap, no two chip selects low, the address stable while a strobe is low,
data stable for the configured setup before and hold after the rising edge
of ``we_n``, the controller never driving while the SRAM drives (``oe_n`` low
or within HOLD + TA_RW cycles after it rises), TA_BANK cycles between banks;
the turnaround checks run across reset, a read cut by reset owing no hold.
It has a backdoor that flips stored bits. A Python model written from this page predicts every read, ACK/ERR,
counter, log register and interrupt. Bound checkers in ``rtl/sva/`` watch
both Wishbone ports and the pins.

10. Internals
=============

Units
-----

======================  ===========================================================
unit                    function
======================  ===========================================================
``sram_edac``           top: parameter checks, two ``iv_reset_sync`` (one resets
                        the control state; the other's output, used as a level,
                        clears the SRAM address, chip-select and data pins at a
                        clock edge), the four units
``sram_edac_regs``      register port, configuration (one ``iv_tmr_reg``), error
                        and protection logs, diagnostics, IRQ status, enables and
                        output flops, TMR_MISMATCH counter
``sram_edac_mem_port``  memory port: decode and protection at acceptance, encoder
                        for write data, request queue (pointers in TMR), response
                        flops
``sram_edac_seq``       pin sequencer: state machine, operation register and
                        timing snapshot (one ``iv_tmr_reg``), capture flops,
                        decoder, merge and re-encode, diagnostics, pin flops
``sram_edac_scrub``     interval timer, pending request, next address and range
                        end (one ``iv_tmr_reg``), pass counter
``sram_edac_enc/dec``   combinational (39,32) encoder and decoder
======================  ===========================================================

Interfaces between the units (signals named source_destination_meaning):

======================================  ==============================================
signal                                  meaning
======================================  ==============================================
``regs_seq_timing``, ``regs_seq_ctrl``  voted TIMING and CTRL
``regs_seq_diag``                       XOR and override arms, masks, override value
``seq_regs_xor_used``, ``_ovr_used``    a bus write took the arm: clear it
``regs_scrub_*``                        SCRUB_INTERVAL, SCRUB_START, SCRUB_END
``regs_mem_wp*``                        WP_CTRL and the two ranges
``mem_regs_wp_valid``, ``_addr``        a write refused by protection (at acceptance)
``mem_seq_head_*``                      oldest request not yet at the pins: kind,
                                        address, codeword, SEL, slot; ``valid``
``seq_mem_pop``                         the sequencer took the head
``seq_mem_done_*``                      a read's or RMW's result: slot, ERR, data
``scrub_seq_req``, ``scrub_seq_addr``   a scrub read is due, and its address
``seq_scrub_grant``                     the sequencer took it
``seq_regs_err_*``                      an error to log: address, syndrome, source,
                                        uncorrectable
``seq_regs_cb_*``                       raw check bits and syndrome for DIAG_LAST_CB
``*_tmr_mismatch``                      a voter disagreed this cycle
======================================  ==============================================

Request queue
-------------

WBUF_DEPTH slots in a ring. The occupied slots run from ``free_ptr``; of
them the first ``n_rsp`` are answered and the first ``n_pin`` have gone to
the pins (or need none). Every accepted request takes a slot, including the
ones answered at decode (unmapped, protected, SEL = 0), so responses keep
bus order. Write data is stored as a codeword. The oldest slot frees in the
cycle in which it is both answered and at the pins, and ``mem_stall_o`` is
the flop of "all slots occupied" after that cycle's updates.

::

   free_ptr        rsp_ptr           pin_ptr          wr_ptr
      |  answered     |  unanswered     |  not yet at    |  free
      v  and at pins  v  (reads, RMW)   v  the pins      v

When no slot waits for the pins, the accepted request falls through to the
sequencer in its acceptance cycle, which is how the pin address loads at the
accepting edge. The response unit answers the slot at ``rsp_ptr`` when its
result is stored, or straight from the sequencer's result in the same cycle,
or the accepted request itself when nothing earlier is unanswered and it is
a posted write or a decode refusal. A read's result is stored in its slot if
an earlier request is still unanswered.

Pin sequencer
-------------

::

   IDLE --> GAP? --> SETUP --> STROBE --> HOLD? --+--> boundary
                                                  |
                      (RMW, scrub read half)      +--> MERGE --> GAP? --> write half

At a boundary (IDLE, the last cycle of an operation, or the parking case
below) the next operation is, in priority: a bus read's write-back, a parked
operation, a due scrub read, the queue head; but if the last operation taken
from the scrubber or the queue was a scrub read, with no idle cycle since, a
waiting queue head goes first. Each operation takes a snapshot
of TIMING when it starts, so a register write applies from the next pin
operation. The pin flops load the decode of the next state: every pin shows
the phase of its own cycle.

Turnaround: before an access the sequencer inserts
``max(TA_BANK if the bank changes, TA_RW if a read strobe is followed by a
write)`` idle cycles, less the idle cycles already spent since the last
operation (counted up to 7). Chip selects are all high in every gap cycle
and when idle; between operations without a gap on the same bank they stay
low. The merge cycle of a read-modify-write does not count towards its
TA_RW. Reset leaves the sequencer as if a read had just ended on an unknown
bank, none of its idle cycles spent: the first write after reset waits
TA_RW and, with more than one bank, the first access waits TA_BANK, both
counted from the release of reset, so the reset cycles come on top (a read
cut by reset owes no hold).

Read-modify-write and scrub reads share one shape: read, merge cycle
(decode from the capture flops, merge and re-encode for RMW, log), then the
write half: always for a correctable or clean RMW, and for a scrub read only
when it is correctable and WB_EN is set (``T_SCRUB`` is the bound; a clean
scrub read takes T_RD + 1). A bus read decodes in the cycle after its
capture. If that decode asks for a write-back and the next operation has
already begun (HOLD = 0: it is in its first gap or setup cycle, no strobe),
the operation register keeps it (*parked*) and the write-back runs first.
A setup abandoned so has had its chip select low: if it was on another bank
than the write-back's, the write-back waits TA_BANK (of its own TIMING
snapshot) like any bank change.

TMR registers
-------------

=============================  =====  ============================================
register (unit)                bits   contents
=============================  =====  ============================================
``u_regs.u_cfg_tmr``           167    CTRL, TIMING fields, SCRUB_INTERVAL,
                                      SCRUB_START/END, WP_CTRL, WP0/WP1 ranges
                                      (bits at ADDR_W = 19)
``u_mem_port.u_queue_tmr``     17     four slot pointers, occupancy, answered
                                      and at-pins levels
``u_seq.u_state_tmr``          91     phase, count, timing snapshot, operation
                                      kind, address, slot, SEL, write-back,
                                      parked and write-half flags, last bank,
                                      last strobe a read, idle count,
                                      write-back request, scrub yield (the last
                                      operation begun was a scrub read), decode
                                      address and slot
``u_scrub.u_state_tmr``        59     interval timer, pending, next address,
                                      range end
=============================  =====  ============================================

All four reload every cycle (the configuration from the vote unless written),
so a single upset is outvoted at once and repaired in the next cycle.
Plain flops: request queue payloads and the sequencer's codewords (each
carries its code), the capture flops, the log, diagnostics and IRQ
registers, and the pin and response flops, which reload from voted state
every cycle: an upset in one of those lasts one cycle. An upset of the
``we_n`` or a chip-select flop can therefore strobe one cycle at the SRAM.

Choices this page leaves open
-----------------------------

- Register writes load at the accepting edge: a read accepted in the next
  cycle returns the new value; the sequencer and scrubber act on it from the
  ACK cycle, the interrupt outputs from the cycle after. Reserved bits are
  ignored and read 0; a byte address with bits 1:0 not zero is unmapped.
- SCRUB_START and SCRUB_END refuse (ERR_O) a value whose bank field is BANKS
  or more, so the scrubber walks mapped words only.
- While SCRUB_EN is 0 and no read is pending, the scrubber follows SCRUB_START
  and SCRUB_END, so enabling starts a pass at SCRUB_START and the first read
  falls due SCRUB_INTERVAL cycles later. With SCRUB_START above SCRUB_END
  every read wraps (reads SCRUB_START only).
- The unmapped check comes first: an unmapped write inside a protected range
  gets ERR_O without a WP_LOG entry. A write with SEL = 0 inside an enabled
  range is refused and logged like any write.
- LOG_STATUS.3 is set when an increment takes ERR_COUNT's CORR or UNCORR
  field or WP_LOG to 0xFFFF.
- ``mem_dat_o`` is zero on write ACKs and on ERR_O. Requests still outstanding
  when CYC falls are answered all the same (Wishbone B4 has the master keep
  CYC until the last response).
- The diagnostic arms are taken by a posted write when it leaves the queue
  for the pins and by a read-modify-write in its merge cycle; a DIAG_CTRL
  write in the same cycle as a use wins.
- Interrupt outputs are flops of ``IRQ_STATUS & IRQ_ENABLE``: they follow the
  status by one cycle.

What was run
------------

Verilator lint (``-Wall``) and slang (``-Werror``) of the simulation file list
at the default parameters and at (BANKS, WBUF_DEPTH, ADDR_W) = (1, 1, 19),
(3, 3, 10) and (4, 4, 24); the Yosys elaboration check; a smoke bench with a
behavioural SRAM (reads, posted, partial and refused writes, single and
double errors with write-back, diagnostics, protection, scrubbing, random
traffic with planted upsets, and the performance figures of section 6 over
twelve timing settings) with the bound checkers on. The tests of section 9
are separate.

Stock-flow synthesis and floorplan (``make synth-edac``, default parameters,
this revision): 9,928 cells, 1,665 flops (the four TMR registers kept all
three copies); with ideal wires the slow-corner setup slack is 6.80 ns
register to register and 3.74 ns from a port (memory-port inputs into the
SRAM data-out flops). The reset synchronizer carries keep attributes: without
them Yosys merges the two synchronizers, and the pins' synchronous clear
hangs on the whole reset net, which the flow buffers only at placement.

Layout and gate-level checks
----------------------------

``make pnr BLOCK=sram_edac`` runs the stock OpenROAD flow on
``flow/sram_edac/config.mk`` and ``flow/sram_edac/constraint.sdc`` through
final routing and its reports, outside the source tree, then:

- the flow's own ``run`` step reads the routed database with the extracted
  parasitics and reports, at the slow and the fast corner, every violating
  endpoint, the ten worst setup and hold paths and the worst reset recovery
  and removal check, and counts routed and unrouted nets;
- ``flow/pnr_report.py`` prints those figures with the router's DRC count,
  the power grid check, cells, area and utilisation, and fails on a missing
  report or section, an unparsed line, an unrouted net, a DRC violation, an
  instance off the grid or any negative setup or hold slack;
- ``make gatesim`` runs the routed netlist in Icarus with the PDK's cell
  models (``-gno-specify``): the reset check starts every flop at X, holds
  ``rst_ni`` low four cycles, releases it through the synchronizers and
  requires every non-data output (ACK, ERR, STALL of both ports, both
  interrupts, the SRAM address, chip selects, strobes and output enables)
  known and idle for 2,000 cycles; the top-level test drives both Wishbone
  ports through the block tests' environment against the Python model:
  six words written in both banks and read back, a partial write, a data
  bit and a check bit flipped through the SRAM model's backdoor, both read
  corrected, counted, logged and written back.

Constraints: ``clk_i`` at 13.333 ns for the block, the bus and the pins.
Every port has a maximum delay, for setup, and a minimum delay, for hold.
Maximum: the bus masters and the interrupt controller take 30 % of the
period (4.0 ns) on each bus port (their clock-to-output on inputs, their
input logic and setup on outputs); the pad ring and board take 50 % (6.7 ns)
on each SRAM pin, whose access times the TIMING register counts in cycles.
Minimum: 0 ns on the bus inputs (the masters' clock-to-output has no stated
minimum) and on the SRAM inputs (the pads' minimum is not known; the SRAM
keeps driving past the capture edge); -0.35 ns on the bus outputs, so they
stay for the largest hold time of any SG13G2 flop (0.315 ns at the slow
corner, rounded up); 0 ns on the SRAM outputs (TIMING counts the SRAM's hold
times in whole cycles, so a pin need only change after the edge). Clock
uncertainty 0.3 ns for setup (clock jitter and on-chip variation the flow
does not derate) and 0.1 ns for hold. ``rst_ni`` is false-pathed into the
two reset synchronizers; the synchronized reset's recovery and removal at
every flop are timed, and the second synchronizer's output as an ordinary
path into the pin flops it clears. The die is 585 x 585 um, sized from the
synthesised area (163,159 um2) for about 55 % utilisation.

Icarus 13 miscounts ``$countones`` of an expression, so the SRAM model's
check that at most one chip select is low misfires under Icarus; the
gate-level test makes that check itself on the pins and takes every other
kind of protocol violation from the model.

Figures of ``make pnr BLOCK=sram_edac`` at the default parameters, with the
minimum port delays and ``HOLD_SLACK_MARGIN = 0.1``, on this revision (five
cores beside a CI run, 79 min to the final database, of which detailed
routing 69 min):

=========================  ===================================================
routing                    10,388 nets routed, 0 unrouted; 0 router DRC
                           violations; 0 instances off the power grid
slow corner (1.08 V)       setup WNS +1.130 ns, TNS 0 (``mem_adr_i`` into the
                           SRAM address flops); hold WNS +0.364 ns, TNS 0
fast corner (1.32 V)       setup WNS +5.834 ns, TNS 0; hold WNS +0.013 ns,
                           TNS 0 (``reg_dat_o[14]`` and ``mem_err_o`` against
                           their -0.35 ns minimum delay)
reset recovery / removal   +8.48 / +0.46 ns slow, +11.25 / +0.13 ns fast
cells, area, utilisation   10,334 standard cells, 173,867 um2, 59.0 %
gate-level checks          reset check: 33 non-data outputs known and idle
                           for 2,000 cycles; top-level test passed
=========================  ===================================================

The flow also counts 99 nets over the cell library's fanout limit (no slew or
capacitance violation); the sign-off criteria above do not include it.
KLayout DRC and LVS were not run.
