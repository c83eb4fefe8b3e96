==============================================
iron-vector: time-shared integer vector engine
==============================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

iron-vector is a vector engine for a spacecraft payload processor. Eight
instrument channels push 128-bit commands through their own page of a
Wishbone B4 pipelined slave. All channels share one register pool of NREG
64-bit registers, held in single-port SRAM macros with eight Hsiao check bits
per word, and one SIMD lane datapath (four int16 or eight int8 lanes). A
scheduler interleaves the channels in round-robin slices of SLICE destination
registers, so one long command never locks out the others.

Commands operate on register groups: a head register plus an element count,
with no strip-mining loop (the idea of *Zoozve: A Strip-Mining-Free RISC-V
Vector Extension with Arbitrary Register Grouping Compilation Support*,
section "ISA Extensions and Methodology").

::

                 Wishbone B4 pipelined slave (64-bit data, 8-bit SEL)
                                  |
                       +----------v-----------+          irq_o[CHANNELS-1:0]
                       |  iv_frontend         |------->  irq_fault_o
                       |  pages, pool window  |
                       +--+---------------+---+
                  push    |               | window read/write
             +------------v-----+         |
             | iv_cmd_fifo  x8  |         |
             | (SECDED payload) |         |
             +--------+---------+         |
                      | decoded heads     |
      +---------------v--------+ +------+ |
      | iv_scheduler (TMR)     |-| iv_  | |
      | start arbiter, slices, | |group_| |
      | saved progress, retire | |checker |
      +-----------+------------+ +------+ |
                  | slice context         |
        +---------v---------+  +-------+  |
        | iv_access_seq     |--| iv_gs_|  |
        | (slice owner)     |  | unit  |  |
        +---------+---------+  +---+---+  |
                  | command reads  |      |
   +--------------v-----------------------v--+     +--------------+
   |          iv_port_arb (one per cycle)    |<----| iv_scrubber  |
   +--+-----------------+--------------------+     | iv_zeroize   |
      ^                 | grant                    | iv_fix_queue |
      |        +--------v-----------------+        +--------------+
      |        | iv_pool: iv_sram_wrap,   |
      |        | capture flops, decode    |
      |        +--------+-----------------+
      |                 | corrected words, flags, tags
      |        +--------v-----------------+
      |        | iv_lane_dp  EX1 EX2 ENC  |   (iv_gs_unit: own assembly
      |        +--------+-----------------+    and encoder, second input)
      |                 | one entry per step
      |        +--------v-----------------+
      +--------| iv_write_queue           |
               +--------------------------+

Gather and scatter run in ``iv_gs_unit``, which takes over the pool port from
the access sequencer for the slices of a gather or scatter command (section
9, "Gather/scatter unit").

2. Parameters
=============

All are parameters of ``iron_vector``; an unsupported value stops elaboration
with ``$error``.

==============  =======  ==================  =========================================
parameter       default  supported           meaning
==============  =======  ==================  =========================================
CHANNELS        8        1 to 8              command channels (pages, FIFOs, IRQs)
NREG            512      256, 512, 1024      pool registers; picks the SRAM macros
VLEN            64       64                  bits per register (the macro width)
SLICE           16       1 to 64             steps per scheduling slice
FIFO_DEPTH      4        2, 4, 8             commands queued per channel
SCRUB_INTERVAL  64       16 to 65535         cycles between two scrub reads
==============  =======  ==================  =========================================

Fixed sizes (``iv_pkg``): register fields 13 bits, element count 24 bits,
scalar 32 bits, tag 8 bits, dot accumulator 48 bits, write queue 8 entries,
fix queue 4 entries.

3. Clock, reset and initialisation
==================================

One clock ``clk_i`` (75 MHz, 13.33 ns) for the core and the bus. One
active-low reset ``rst_ni``, asserted asynchronously and released through
``iv_reset_sync`` (two flops, behind its own wrapper). All control state has
the asynchronous reset; datapath registers that are qualified by a reset
valid bit do not.

After reset ``iv_zeroize`` writes the all-zero codeword (zero data, zero
check bits, a valid Hsiao codeword) to every pool word, one per cycle, NREG
cycles. Until it finishes the port arbiter grants nothing else: commands
queue but do not start, pool window accesses stall, the scrubber does not
count. ``INIT_STATUS.DONE`` reads 1 afterwards.

4. Command format
=================

A command is written as CMD_LO (bits 63:0) then CMD_HI (bits 127:64); the
write of CMD_HI pushes the 128 bits into the channel's FIFO.

========  ============  =====================================================
bits      field         meaning
========  ============  =====================================================
5:0       opcode        1 ADD, 2 SUB, 3 MUL, 4 AXPY, 5 DOT, 6 GATHER,
                        7 SCATTER; every other value is illegal (0 included)
6         ew            element width: 0 int8, 1 int16
7         sf            scalar form: vs2 replaced by the scalar (ADD, SUB,
                        MUL, DOT only)
20:8      vd_head       destination head register
33:21     vs1_head      first source head register
46:34     vs2_head      second source (or index vector) head register
55:47     reserved      must be zero
63:56     tag           echoed in status and error detail
87:64     count         element count (destination elements; DOT: source)
95:88     reserved      must be zero
127:96    scalar        scalar operand, source or destination length
========  ============  =====================================================

Elements and groups
-------------------

With L = VLEN / EW lanes per register (8 for int8, 4 for int16), element i of
a group with head h lives in register h + i / L, lane i mod L, and lane j is
bits [j*EW +: EW]. A group of n elements covers registers h to
tail = h + ceil(n / L) - 1. (The requirements' tail = head + length x EW /
VLEN names the register past a group of whole registers; a partial last
register rounds up.) Indices are unsigned 16-bit for both widths.

Operations
----------

Arithmetic is two's complement, modulo 2^EW, on signed elements. The scalar
operand supplies its low EW bits (signed) where it stands for an element.

=========  ===========================================================
operation  result for element i < count
=========  ===========================================================
ADD        vd[i] = vs1[i] + vs2[i]   (sf: vs1[i] + s)
SUB        vd[i] = vs1[i] - vs2[i]   (sf: vs1[i] - s)
MUL        vd[i] = low EW bits of vs1[i] x vs2[i]   (sf: x s)
AXPY       vd[i] = a x vs1[i] + vs2[i], a = s
DOT        vd = sign-extend-64( sum vs1[i] x vs2[i] )  (sf: x s), summed
           exactly in 48 bits
GATHER     vd[i] = vs1[vs2[i]] if vs2[i] < s (source length), else 0
           and flag GATHER_OOR
SCATTER    vd[vs2[i]] = vs1[i] if vs2[i] < s (destination length), else
           skipped and flag SCATTER_OOR; duplicates: last i wins
=========  ===========================================================

Elements of a partial last destination register past the count keep their
old value. A DOT writes the whole destination register. The 48-bit
accumulator cannot overflow: the largest product is 2^30 (-32768 x -32768)
and the pool holds at most 1024 x 4 int16 elements, so the sum stays below
2^42 in magnitude. A count of zero completes at once with no pool access.

When vs1_head equals vs2_head (not scalar form) the two sources are the same
group: the sequencer reads each register once and the datapath uses it as both
operands. An element-wise command on R registers then needs 2R port slots and
a DOT R.

5. Start checks
===============

Operand ranges, per the architecture's table:

=========  ==========================  ======================  =====================  ==================
operation  vd                          vs1                     vs2                    scalar
=========  ==========================  ======================  =====================  ==================
ADD SUB    count, EW                   count, EW               count, EW (not sf)     sf operand
MUL
AXPY       count, EW                   count, EW               count, EW              multiplier a
DOT        1 register                  count, EW               count, EW (not sf)     sf operand
GATHER     count, EW                   s elements, EW          count x 16 bit         source length
SCATTER    s elements, EW              count, EW               count x 16 bit         destination length
=========  ==========================  ======================  =====================  ==================

The group checker evaluates one candidate a cycle, rules in this order; the
first that fails decides.

1. CMD_ECC: the FIFO entry holds an uncorrectable error.
2. ILLEGAL: opcode not listed, a reserved field non-zero, or sf set on AXPY,
   GATHER or SCATTER.
3. RANGE: a used range whose tail is at or past NREG, or whose head plus
   length needs more than 13 bits (count large enough to wrap). A zero count
   has no ranges and passes 3 to 5. An operand of zero elements (GATHER or
   SCATTER with s = 0) has no range either: no check or hazard applies to it.
4. WINDOW: vd outside the channel's write window, or a used source outside
   its read window. Windows are inclusive [base, limit].
5. OVERLAP: element-wise vd must, for each source, have that source's head
   or not overlap it; GATHER and SCATTER vd must overlap neither source. DOT
   may overlap (its one write follows its last read).
6. Hazard (wait, not an error): a used source overlaps the vd of another
   channel's active command, or vd overlaps any used range of another
   channel's active command. The same test runs against every *older
   reservation*: a command that was answered WAIT keeps its ranges reserved
   while it waits, and a candidate whose own reservation is younger (or who
   has none yet) also waits if it conflicts with an older one.

A command that starts is visible to the next cycle's check, so two
conflicting commands never both start. A started command never waits on
anything but the port. Waiting commands are served in the order they first
waited: the oldest reservation depends only on running commands, which
retire, so a waiting command starts once the commands it conflicts with have
retired, and a stream of later commands on another channel cannot overtake it
(without the reservation, a writer channel's next command would win the start
race after every retire). The engine cannot deadlock: reservations are totally
ordered by age and running commands never wait.

The checks decide on the FIFO head registers' raw bits; no corrector sits on
the decision path. A head whose syndrome is non-zero (*dirty*) is trusted in
no decision of that cycle, and the FIFO corrects it in place by the next:

=====================================  ==============================================
dirty in the cycle                     effect
=====================================  ==============================================
pick of its own channel                pick cancelled, pointer kept; picked again on
                                       clean bits (an uncorrectable head is picked
                                       and rejected CMD_ECC)
check against its active or reserved   check cancelled: no START, REJECT or
command's ranges                       reservation change; checked again
pool window query, active command      counts as a hit (the write gets ERR_O rather
                                       than land in a running command)
=====================================  ==============================================

The other channels' tails are registered every cycle from their raw heads
(plain flops with a parity bit, marked stale when that head was dirty), so
the hazard compares start from flops; a stale or odd tail register cancels
like a dirty head and is reloaded the next cycle. The candidate's decode
register is plain flops with a parity bit; an odd one cancels its check. Each
cancelled cycle adds one cycle to the start-decision bound (three cycles for
a head alone).

6. Errors and status
====================

=================================================  ===================================================
event                                              effect
=================================================  ===================================================
rejected command (rules 1 to 5)                    nothing written; retires at once with its code and
                                                   tag; ERROR IRQ event; channel halts
uncorrectable read in a command operand            no write of that command from the poisoned step on;
                                                   error detail reports the destination registers
                                                   written; UNCORRECTABLE; ERROR IRQ; channel halts
gather index >= source length                      element written as zero; flag GATHER_OOR
scatter index >= destination length                element skipped; flag SCATTER_OOR
uncorrectable gather or scatter read               index, source or merge word: as for an operand,
                                                   no write from the write unit that needs it on;
                                                   WRITTEN counts registers (gather) or elements
                                                   (scatter)
parity error in a gather/scatter queue entry       as an uncorrectable gather or scatter read: no write
                                                   from the write unit that holds it on; GS_PARITY;
                                                   ERROR IRQ; channel halts; counted in GS_PARITY
uncorrectable partial accumulator (DOT)            the command is aborted before its one write;
                                                   ACC_ECC; ERROR IRQ; channel halts; counted in
                                                   DATA_ECC
correctable error in a partial accumulator         corrected on use, counted in DATA_ECC
correctable error, any pool read                   corrected, written back by the fix queue, counted
correctable error in a FIFO entry                  corrected when the entry reaches the head, written
                                                   back into the FIFO's head register in the next cycle
                                                   (unless popped or flushed), counted once in FIFO_CORR
TMR disagreement                                   voted away, repaired next cycle, counted
Wishbone: SEL not all ones, unmapped or            ERR_O, no side effect
misaligned address, write to a read-only
register, pool window write inside an active
command's range, window write while locked,
push to a full FIFO
pool window read of an uncorrectable word          ERR_O, counted and logged
=================================================  ===================================================

A halted channel keeps its queued commands and starts none until software
writes RESUME (start the next) or FLUSH (drop the queue; the channel goes
idle, or waiting if a push in the flush cycle was kept) in CONTROL.
Both are ignored on a channel that is not halted. A push accepted in the
cycle of a flush is kept as the only entry: it was issued after the flush
request.

7. Address map
==============

Byte addresses, every register 64 bits, accessed with SEL = 0xFF only.

================  =====================  ============================================
address           region                 contents
================  =====================  ============================================
0x0000 + 0x100 c  channel page c         c < CHANNELS
0x0800            global page
0x1000 + 8 r      pool window            register r < NREG
================  =====================  ============================================

Channel page
------------

======  ==============  ====  ===========================================================
offset  register        type  fields
======  ==============  ====  ===========================================================
0x00    CMD_LO          RW    [63:0] command bits 63:0 (staging)
0x08    CMD_HI          RW    [63:0] command bits 127:64; a write pushes {CMD_HI, CMD_LO}
0x10    STATUS          RO    [2:0] STATE (0 idle: FIFO empty; 1 waiting: commands
                              queued, none started, also while the next head is
                              refilled from the command store; 2 active, 3 aborting,
                              4 halted); [7:4] ERR_CODE (the last rejected or aborted
                              command's; kept until the next); [9:8] FLAGS (8
                              GATHER_OOR, 9 SCATTER_OOR); [15:12] FIFO_LEVEL; [16]
                              FIFO_FULL; [31:24] TAG of the active or last command;
                              [44:32] PROGRESS (next step, as saved at the channel's
                              last slice switch); [60:48] WRITTEN (registers written
                              by the active command, live; scatter: elements)
0x18    ERR_DETAIL      RO    [3:0] code; [15:8] tag; [28:16] destination registers
                              written (scatter: elements) by the failed command
0x20    IRQ_STATUS      W1C   [0] DONE (retired without error); [1] ERROR (rejected or
                              aborted); [2] FLAG (a sticky flag was set)
0x28    IRQ_ENABLE      RW    same bits; reset value 0x2 (ERROR enabled)
0x30    CONTROL         WO    [0] RESUME; [1] FLUSH; [2] CLEAR_FLAGS; reads 0
0x38    RD_WINDOW       RW    [12:0] base; [44:32] limit; reset 0 and NREG-1
0x40    WR_WINDOW       RW    as RD_WINDOW
0x48    LOCK            RW    [0] LOCK: writing 1 sets it, only reset clears it
0x50    RETIRED         RO    [31:0] commands retired (done or failed)
======  ==============  ====  ===========================================================

Codes in ERR_CODE and ERR_DETAIL: 0 none, 1 ILLEGAL, 2 RANGE, 3 WINDOW,
4 OVERLAP, 5 UNCORRECTABLE, 6 CMD_ECC, 7 GS_PARITY, 8 ACC_ECC.

Writes to RD_WINDOW or WR_WINDOW while LOCK is set get ERR_O. Other offsets
are unmapped. CONTROL is writable and reads 0 (it is not read-only).

Global page
-----------

======  =================  ====  ======================================================
offset  register           type  fields
======  =================  ====  ======================================================
0x00    ID                 RO    [31:0] 0x49564543 ("IVEC"); [63:32] version 0x00010000
0x08    PARAMS             RO    [3:0] CHANNELS; [19:8] NREG; [31:24] VLEN; [39:32]
                                 SLICE; [47:40] FIFO_DEPTH; [63:48] SCRUB_INTERVAL
0x10    SCRUB_CTRL         RW    [0] ENABLE, reset 1
0x18    SCRUB_STATUS       RO    [12:0] next scrub address; [63:32] sweeps completed
0x20    SCRUB_ERR          RO    [31:0] uncorrectable words found by the scrubber;
                                 [44:32] last address; [55:48] last syndrome
0x28    ECC_CORR           RO    [31:0] corrected reads, any source
0x30    ECC_UNCORR         RO    [31:0] uncorrectable reads, any source
0x38    ECC_LAST           RO    [12:0] address; [23:16] syndrome; [26:24] source;
                                 [28] uncorrectable; [31] valid
0x40    FIX_STATUS         RO    [31:0] write-backs done; [63:32] entries dropped
                                 because the fix queue was full
0x48    TMR_MISMATCH       RO    [31:0] cycles with a voter disagreement
0x50    FAULT_IRQ_STATUS   W1C   [0] UNCORR (an uncorrectable read, any source);
                                 [1] TMR (a voter disagreement); [2] FIX_DROP
0x58    FAULT_IRQ_ENABLE   RW    same bits; reset value 0x1
0x60    INIT_STATUS        RO    [0] DONE (pool zeroized)
0x68    FIFO_CORR          RO    [31:0] command FIFO entries corrected at the head
                                 (one per entry with a correctable error in either half)
0x70    GS_PARITY          RO    [31:0] gather/scatter queue entries with a parity
                                 error (each aborts its command)
0x78    DATA_ECC           RO    [31:0] corrected partial accumulator words; [63:32]
                                 uncorrectable ones
======  =================  ====  ======================================================

Counters saturate at all ones. Source codes in ECC_LAST: 0 init, 1 fix,
2 scrub, 3 write queue, 4 bus, 5 command (sequencer), 6 gather/scatter.

Flags are sticky per channel: set when the write unit (gather destination
register, scatter run) that holds the out-of-range element leaves the write
queue, so they are set by the time of the command's DONE; an aborted command
sets them only for the write units it completed. A newly set flag raises
IRQ_STATUS.FLAG. CONTROL.CLEAR_FLAGS clears them; a flag never halts the
channel.

``irq_o[c]`` is the OR of channel c's IRQ_STATUS & IRQ_ENABLE;
``irq_fault_o`` the same for the fault bits.

8. Wishbone timing
==================

64-bit data, 16-bit byte address ``wb_adr_i`` (bits 2:0 must be zero), 8-bit
SEL. A request is accepted when CYC & STB & !STALL; each accepted request gets
exactly one ACK or ERR, in order.

::

   cycle        n        n+1      n+2 ...  k        k+1
   register     accept   ACK/ERR
   pool window  accept   STALL=1  STALL=1  ACK/ERR  STALL=0

Register accesses answer in the next cycle, one per cycle back to back. So
do accesses refused at decode (SEL not all ones, unmapped or misaligned
address, read-only register, locked window, full FIFO), pool window addresses
included.
STALL is high while the block is in reset (including the two cycles of the
reset synchroniser), so no request is accepted that could not be answered. A pool
window access holds STALL from the next cycle until its response. A read's
response comes three cycles after its port grant (grant, macro, capture,
decode); a write's in the cycle after its grant. A window write is checked
against the active commands' ranges in every cycle it waits; the port request
is a flop, so the check of one cycle decides the request of the next. A write
granted in the cycle a command starts, or in the cycle after, lands before that
command's first pool access (which comes two cycles after its start at the
earliest) and so behaves as a write made before the command; a later one gets
ERR_O. CYC dropped
before the grant abandons the access (no pool access, no response); dropped
after the grant, the access completes and its response is dropped. A push to
CMD_HI writes the FIFO in the accept cycle; its ACK is the *push acknowledge*
the latency targets count from.

9. Micro-architecture
=====================

Pipeline
--------

::

   SEQ -> PORT  -> MEM   -> RDC     -> DEC          -> EX1          -> EX2           -> ENC    -> WQ
   req    grant    macro    capture    syndrome,       operands,       axpy add,         merge,    queue,
   flops  mux      access   flops      correct;        SIMD multiply   dot carry-save    encode    port
                                       datapath                        sum + acc
                                       registers the
                                       read's channel
                                       fields, selects

Suffixes ``_mem``, ``_rdc``, ``_dec``, ``_ex1``, ``_ex2``, ``_enc`` name the
stage a signal belongs to. A read granted in cycle t is captured at the end of
t+1 and its corrected response (``pool_rsp_t``) is visible in t+3. The step
completes in EX1 in the cycle its last read's response is visible; the write
queue entry is visible three cycles later and asks for the port at once.

The macro's clock-to-output is about 6.4 ns of the 13.33 ns period at the slow
corner, so its output goes only into the capture flops. Address, write data
and controls come from requester flops through the port multiplexer.

Latency budget (design aim; the targets are fixed):

======================================  ==========  ======
segment                                 budget      design
======================================  ==========  ======
push acknowledge to first read grant    6           3
last read grant to last write grant     8           6
last write grant to STATUS, IRQ         2           1, 2
======================================  ==========  ======

Targets, all with the scrubber running: an element-wise command on R
destination registers at most 3R+24 cycles from push acknowledge to its DONE
IRQ, a dot product at most 2R+24; with eight channels saturated no channel
waits more than 400 cycles between slices; every pool word scrubbed at least
once per 40,000 cycles. An element-wise command with distinct sources has R
<= NREG/2 = 256 (vd, vs1 and vs2 cannot all fit otherwise), so at most
ceil((3R+9)/64) = 13 scrub slots fall inside it and the fixed overhead of
about 9 cycles fits.

The targets are the requirements' figures at the default parameters. At
other values an element-wise command or dot product takes at most the larger
of its figure and S + ceil((S + 24) / (SCRUB_INTERVAL - 1)) + 24 cycles
(S = 3R, dot product 2R), the form of the gather/scatter bound: at
SCRUB_INTERVAL = 16 the scrub slots alone take a long command past 3R + 24.
``make test`` measures both forms: element-wise commands and dot products
at the defaults against the figures, and at the second parameter set of the
verification plan against the larger of the figure and this bound (S = 2R
for an element-wise command whose two sources are one group), beside the
gather/scatter bound.

Timing at 75 MHz
----------------

Register-to-register paths keep at least 2.7 ns of setup slack at the slow
corner (20 % of the period, left for wires and placement), measured by
``make synth``. The long paths of the first synthesis were cut as follows;
none of the cuts adds a cycle to a command (the latency targets were measured
before and after: element-wise R = 256 stayed at 789 to 790 cycles).

============================  ==============================================  ======
path                          cut                                             cycles
============================  ==============================================  ======
datapath EX1: channel field   fields and operand selects registered in DEC    0
select, operand select, SIMD  from the response tag the pool carries beside
multiply                      the correction (its ``_dec`` tag)
dot product sum into the      one carry-save sum of the four lane products    0
encoder                       and the accumulator, one carry chain; the
                              accumulator is read and corrected in EX1 and
                              registered, so no corrector is in series with
                              the sum (see Dot accumulators)
CMD_HI push decode into the   the push buffer and its row load on any push;   0
FIFO payload enables          the FIFOs' choice of head register or store
                              sets only the buffer state; encoders feed only
                              the data inputs
FIFO head into the start      a head register per FIFO whose raw data bits    0
check                         feed the decision, with a dirty flag (syndrome
                              non-zero) computed beside them; a dirty head
                              cancels that cycle's decision and is corrected
                              in place; the head is loaded corrected from
                              the command store or straight from the push;
                              every head decoded in parallel and the pick's
                              one-hot selecting the decode; tails decoded in
                              the pick cycle and registered per channel,
                              compares in the check cycle
============================  ==============================================  ======

Layout sign-off (``make pnr``) runs the stock OpenROAD flow on
``flow/config.mk`` and ``flow/constraint.sdc`` through final routing, then
reads the flow's final reports: every net routed, no router DRC violation,
setup and hold slack not negative at the slow and the fast corner (WNS, TNS
and the ten worst paths of each), cell count, area and utilisation. It then
runs the gate-level checks on the routed netlist in Icarus with the PDK's
cell models and the project's SRAM macro models: the reset check from
unknown state (every non-data output known and the engine idle after reset)
and one top-level test through Wishbone against the reference model (a dot
product and an add on two channels, a gather, a single-bit pool upset read
corrected). The constraints: ``clk_i`` at 13.333 ns; 30 % of the period
(4.0 ns) as the maximum delay on every input and output for the bus master
and the interrupt controller (setup); minimum delays for hold of 0 ns on
inputs (the master's clock-to-output has no stated minimum) and -0.35 ns on
outputs (they stay for the largest hold time of any SG13G2 flop, 0.315 ns at
the slow corner, rounded up); clock uncertainty 0.3 ns for setup and 0.1 ns
for hold (clock jitter and on-chip variation); ``rst_ni`` false-pathed into the reset
synchroniser, whose output's recovery and removal are timed. The machinery
is ready and has been run in full on the ``sram_edac`` block; it has not yet
been run on the engine (the engine's top-level test module has been run on
the RTL only).

Pool port
---------

One access per cycle. Fixed priority, highest first: init (zeroize), fix
write-back, scrub read, write queue, bus window, command reads (``SRC_CMD``,
then ``SRC_GS``). The arbiter is work-conserving and combinational on flopped
requests; the grant is the requester's flop enable. Bounds: a scrub read is
granted within 8 cycles of falling due (only fix entries, at most 4, rank
above it); a bus window access within 16 cycles of its request (above it the
fix entries, one scrub and the write queue's 8 entries).

Nothing refills the write queue while a window request stands. Every entry
holds a credit. A sequencer step's entry needs its command reads, which rank
below the bus. The gather/scatter unit commits no write unit (takes no
credit) while the front end's window request flop is set, even from words it
already holds (a forwarded or full-hit scatter run, a gather register whose
source words are buffered). In one wait the write queue is therefore granted
at most 8 times and then asks for nothing; with the fix queue and the
scrubber the longest wait is 14 cycles (``make formal``). Between window
accesses the request is low for at least 3 cycles (4 after a read), and the
unit commits in them, so a window stream delays gathers and scatters but
never stops them; with no window traffic the hold costs nothing.

Reads are issued ahead of writes; the sequencer holds one credit per write
queue entry, taken at a step's first read and returned when the step's entry
leaves the queue, so the queue cannot overflow and no stage waits on a later
one.

SECDED
------

Hsiao (72,64): codeword[63:0] is data, codeword[71:64] check bits. Data bit i
has parity-check column ``HsiaoColumns[i]`` (``iv_pkg``): the 56 weight-3
bytes in ascending order, then the first 8 weight-5 bytes ascending; check
bit j has column 1 << j. check[j] is the XOR of the data bits whose column has
bit j set. The syndrome is stored check XOR recomputed check: zero is clean,
a column match corrects that bit (data or check), anything else is
uncorrectable. The all-zero word is a codeword.

Fix queue
---------

A correctable read from any source queues (address, corrected codeword). An
entry is dropped if any write to its address is granted after its read: the
pool marks a response ``stale`` when such a write was granted while the read
was in flight, and the queue drops entries on every later matching write
grant. This keeps a corrected stale word from overwriting a newer result (an
in-place add whose vd equals vs1). A full queue drops the new entry and counts
it; the scrubber repairs the word later. An entry leaving in the same cycle
makes room: the new entry is kept. With fix write-backs ranked first the queue
rarely holds more than one entry; its depth covers bursts of corrected reads
while init or another fix holds the port.

Scrubber
--------

One read every SCRUB_INTERVAL cycles, the interval counted from when it fell
due, not from the grant, so a sweep takes NREG x SCRUB_INTERVAL cycles plus
one grant delay (32,776 at the defaults). The address wraps over NREG.
Correctable words go to the fix queue like any read; uncorrectable ones are
counted and logged (address, syndrome) for the global page and raise the fault
IRQ. Enabled out of reset by SCRUB_CTRL.ENABLE.

Command store
-------------

Each channel's FIFO keeps its head entry in a head register (two Hsiao
codewords, 144 flops) and the entries behind it in one command store that
all channels share (``iv_cmd_store``): one single-port SRAM of CHANNELS x
FIFO_DEPTH x 2 rows behind ``iv_store_sram_wrap``, one row per 64-bit half.
Each entry keeps the row pair of its ring position, so the entry being
refilled keeps its rows while a push fills the last free position.

==========  =================  ===================================  ===============
FIFO_DEPTH  rows, CHANNELS=8   data bits (64 rows or fewer: 64x64)  check-bit flops
==========  =================  ===================================  ===============
2           32                 RM_IHPSG13_1P_64x64                  256
4           64 (defaults)      RM_IHPSG13_1P_64x64                  512
8           128                RM_IHPSG13_1P_256x64                 1,024
==========  =================  ===================================  ===============

The wrapper ties the bit masks to ones, disables BIST, ties A_DLY to 1 and
keeps the check bits in a flop array with a registered read (4,096 bits or
fewer); the macro's output goes straight into the store's capture flops.

::

   push (CMD_HI) --> encoders --+--> head register     (empty FIFO, pop of the
                                |                        only entry, flush)
                                +--> push buffer --> port --> SRAM + check flops
   pop --> refill request (TMR) ------------------> port     |
                                                              v
   head register <-- corrector <-- capture flops <-----------+

* Push. A push into an empty FIFO, into one whose only entry is popped in the
  same cycle, or in a flush cycle goes straight into the head register: it is
  the head in the next cycle, as without the store. Any other push goes into
  the one-entry push buffer, which writes the low half in the next cycle and
  the high half in the one after (the buffer has the port first).
* Busy. ``store_fe_busy_o`` is high in the cycle after a store push, while
  the buffer still holds both halves. The front end must hold STALL while it
  is high: a push into the store then would find no room, and the FIFO
  ignores it (asserted against). Pushes in CMD_LO/CMD_HI pairs never meet
  it (the CMD_LO write falls in that cycle, so a front end that stalls only
  CMD_HI writes loses nothing); back-to-back CMD_HI writes lose one bus
  cycle per store push.
* Refill. A pop with entries behind the head requests the new head's two
  rows. Port priority: push buffer, then the high half of the refill under
  way, then new refills round-robin over channels. Each row is read in one
  cycle, captured at the end of the next, corrected and loaded into the head
  register in the cycle after. A pop in cycle t gives a valid head in t+5
  with the port free (t+1 before the store). Each push-buffer write in the
  way adds a cycle (a store push in the pop cycle: t+7), and each refill of
  another channel ahead of it two. Store pushes stop once the store is full,
  so without a flush a refill waits at most 2 x CHANNELS x (FIFO_DEPTH - 1)
  cycles for pushes (a burst of that many pushes behind queued commands).
* Flush. The read pointer moves to the write pointer and the refill state
  goes idle; a refill response still in flight (at most two cycles) is
  ignored, and a push in the flush cycle becomes the head.
* Errors. The refill corrector reports a corrected entry once (FIFO_CORR,
  one count if either half or both were corrected) and loads an
  uncorrectable half as stored, so the head register raises
  ``fifo_sched_head_ecc_err_o``.

Level, read and write pointers, the refill state, the push buffer's state
and row, the round-robin pointer and the read tags are TMR registers; the
payload (head registers, push buffer, store, capture flops) is SECDED only.

Latency. A command pushed into an empty FIFO reaches its head exactly as
before, so the targets of section 9 are unchanged for a command alone. A
command queued behind another starts up to four cycles later after the
earlier one retires (the refill); the slice-wait target counts waits between
slices of one command, which the refill does not touch.

Scheduler and slices
--------------------

Per channel the scheduler keeps, in TMR registers: state, next step, registers
written, whether every step was issued, whether the channel is in the
sequencer, error code, tag and count, sticky flags, the saved abort code and
the step count. Round-robin pointers, reservations and the candidate are TMR
registers too. A command stays at its FIFO head from push to retire, in a
SECDED-protected head register, so no other copy of its fields is kept:

==========================  ===========================  ==================================
field                       read from                    why
==========================  ===========================  ==================================
datapath and slice fields   corrected head               a corrected upset cannot reach
(``cmd_info_t``)                                         the data path
step count ``nsteps``       TMR copy, loaded at START    the gather/scatter unit compares
                                                         it after its channel select; the
                                                         corrector and the step adder in
                                                         front would not fit the cycle
operand ranges (hazards,    raw head fields and the      from flops for the check cycle;
pool window query)          checker's per-channel tail   dirty, stale or odd cancels
                            registers
tag at START and REJECT     corrected head               not on the decision path
==========================  ===========================  ==================================

An uncorrectable error that arises in a running command's head register (two
upsets in one head before the FIFO corrects the first) is outside the fault
model: it cancels every check against that command until it retires, but its
fields are not trusted.

* Start arbitration: one candidate a cycle, round-robin over channels in
  state WAITING whose FIFO head is valid. In the *pick* cycle the scheduler
  registers the candidate's channel and the group checker registers its
  decode of the picked raw head (operation class, ILLEGAL, RANGE, zero count,
  heads and tails below NREG; plain flops with parity); in the *check* cycle
  the checker compares the registered ranges with the windows and the other
  channels' ranges and decides: START (state ACTIVE, step count saved; a zero
  count retires at once), REJECT (retire with the code, halt) or WAIT, unless
  it cancels the check (see the start checks). A channel under check is not picked again, and nothing can
  pop or flush a picked channel's FIFO before its check, so the registered
  decode is never stale.
* Slices: round-robin over ACTIVE channels that are not in the sequencer and
  have steps left. The sequencer holds the current context and one preloaded
  next context. A slice is SLICE steps, cut short when the command's steps are
  all issued. At a slice end the sequencer switches to the preloaded context
  (at most 2 idle port cycles) or, with none loaded, continues the same
  channel with no gap, and reports the leaving channel's progress.
* Sequencer: the request register is loaded when empty or granted. A step
  takes one write-queue credit at its first read; the credits start at the
  queue depth and come back when an entry leaves. Reads of step k are issued
  back to back in the sequencer's own stream (other requesters may come
  between them at the port), VS1 first. A step abandoned by an abort before
  its last read was granted gives its credit back at once.
* Lane datapath: the step's operands are collected from the command
  responses; a VS1 response always starts a new step. The step enters EX1 in
  the cycle its ``step_end`` response is visible. Every step pushes exactly
  one write-queue entry. An uncorrectable operand poisons the step: the
  entry becomes a retire marker without a write, an abort event goes to the
  scheduler, and the channel's later steps of that command push entries
  without a write and without ``last``. The first step of the next command
  clears the poison.
* Retirement: when the command's last write queue entry leaves the queue.
  STATUS updates in the next cycle, the FIFO pops, the DONE or ERROR event
  goes to the front end. The channel goes WAITING if commands are queued
  behind it (a zero-count retirement and RESUME likewise), otherwise IDLE;
  WAITING falls back to IDLE only when the FIFO is empty, so software
  polling STATE never reads idle with FIFO_LEVEL non-zero.
* Abort: the lane datapath reports an uncorrectable operand; the channel goes
  ABORTING, the sequencer drops its contexts at once, the datapath turns the
  rest of its steps into entries without writes, and the command retires
  UNCORRECTABLE when its marker entry leaves the queue; then HALTED.

With every channel saturated a channel waits at most seven slices of 3 x
SLICE = 48 port slots, plus 2 switch cycles a slice and about 6 scrub slots:
about 360 cycles, against the 400-cycle target.

Gather/scatter unit
-------------------

``iv_gs_unit`` executes GATHER and SCATTER. The access sequencer stays the
owner of every slice: it loads, preloads and switches contexts, reports
progress and holds the write-queue credits for all commands. When its current
context is a gather or scatter it issues nothing itself and hands the slice to
the unit, which has its own port request register (requester ``SRC_GS``,
lowest priority, after the sequencer's ``SRC_CMD``; the two never issue for
the same slice), takes credits from the sequencer's counter, assembles and
encodes its own result words and pushes them into the write queue's second
input. The lane datapath ignores ``SRC_GS`` responses.

::

   iv_access_seq --start, chan, next_step, run, pre_live, credit_avail-->  iv_gs_unit
                 <--done, next_step, all_issued, credit_take---------------
   iv_gs_unit: index buffer -> element walk -> request register -> port
               pool responses (SRC_GS) -> index buffer (VS2) | assembly (VS1, VD)
               assembly -> encoder -> write queue (second input, waits while the
               lane datapath pushes)

Notation: L lanes per register (8 int8, 4 int16), n the count, s the scalar,
idx[i] the i-th index (bits [16*(i mod 4) +: 16] of register vs2_head + i/4,
unsigned), compared with s as unsigned 32-bit numbers.

**Gather.** Destination register k holds elements kL to min(kL+L, n)-1. An
element with idx[i] >= s is written as zero and flags GATHER_OOR; otherwise
it is lane idx[i] mod L of source word vs1_head + idx[i]/L. Walking the
elements in order, a source word is read for an in-range element whose source
word differs from the word of the previous in-range element of the slice
(and for the first in-range element of a slice); out-of-range elements read
nothing and do not break the sequence, so consecutive elements on one word
share one read, across register boundaries too. A partial last register (n
not a multiple of L) reads its old word once (``OPND_VD``) and keeps the lanes
past the count. One write per destination register.

**Scatter.** Source register k (elements kL onwards) is read once
(``OPND_VS1``). An element with idx[i] >= s is skipped and flags SCATTER_OOR;
otherwise it goes to lane idx[i] mod L of destination word vd_head + idx[i]/L.
A *run* is a maximal sequence of elements whose in-range elements all hit
one destination word; out-of-range elements do not end it. A run ends when an
in-range element hits another word, at the command's end, or at the end of a
slice after which the unit switches to another context. Its word is built in
a merge buffer in element order (the last element on a lane wins), then
written once:

* every lane hit: written without a read;
* otherwise the old word is the base. If one of the unit's previous
  ``GsFwdRuns`` = 7 write units (of any channel, in the unit's order) wrote
  this word for the same command, the base is forwarded from the newest such
  unit's assembled word, with no pool read; otherwise the word is read from
  the pool (``OPND_VD``).

The forwarding is what makes a destination read see the command's own
earlier writes: every write unit holds a write-queue credit from its commit
until its write is granted, and there are ``WqDepth`` = 8 credits, so when run
m commits, runs m-8 and older have left the write queue and their words are in
the pool; runs m-7 to m-1 are forwarded. The bound checker asserts that no
merge read reaches the port while a write of the unit to the same word is
committed and not yet granted. A command's first slice clears the channel's
entries from the forwarding window, so a later command never sees an
aborted command's unwritten words.

**Index reads** (``OPND_VS2``) run ahead of the element walk through a small
buffer, so that the walk finds the index of its next element ready and the
port never waits on an index response except at the start of a slice. Every
index word is read once per command.

Write units and entries:

==========  =========================  =========================================
operation   write unit                 entry fields
==========  =========================  =========================================
gather      one destination register   ``wr_inc`` 1; ``flags`` GATHER_OOR if an
                                       element of the register is out of range
scatter     one run                    ``wr_inc``: the elements from the end of
                                       the previous entry of the command to the
                                       element before the one that ended the run
                                       (the last run: to the end); ``flags``
                                       SCATTER_OOR for the skipped elements among
                                       them
==========  =========================  =========================================

A scatter whose last elements hold no run (all of them out of range, or every
element) ends with an entry without a write that carries ``last``, its
``wr_inc`` and flags; the same at a slice end that leaves skipped elements
behind no run. Each entry takes one credit at its commit; every credit taken
gives exactly one entry.

**Slices.** A gather or scatter slice is a budget of B = max(3 x SLICE, W)
port slots (reads the unit issues plus writes it commits), W the worst case
of one register of the command: 7 (gather int16: 1 index, 4 source, 1 tail,
1 write), 12 (gather int8), 10 (scatter int16: 1 source, 1 index, 4 merge
reads, 4 writes), 19 (scatter int8). At the defaults B = 48. The unit starts a
register (gather: destination, scatter: source) only if its worst case fits
what is left of the budget, so a slice never takes more than B slots, overrun
included. When the budget is used up the slice ends only if a live preload
waits in the sequencer: the unit finishes its started registers, writes out
the open run, reports the next register as progress and stops. Without a
preload it starts a fresh budget and goes on with no gap, the open run kept.
Progress (STATUS.PROGRESS) is a register index, as for the other operations.

**Aborts.** An uncorrectable index, source or merge word poisons the write
unit that needs it: for gather the destination register holding the first
element that uses the word (a poisoned tail read: the last register); for
scatter the run open when the walk reaches the first element of a poisoned
index word (its indices are unknown), the run that holds the first element of
a poisoned source word (an open run that this element ends is still written),
or the run whose merge read was poisoned; a poisoned source word aborts the
command even when all its elements are out of range. That write
unit becomes the marker entry ``{write 0, last 1, aborted 1}``, the unit
reports the abort to the scheduler and issues nothing more for the command;
entries it had already committed after it leave without a write and without
``last``. Earlier write units are written. WRITTEN counts destination
registers (gather) or elements (scatter: the sum of ``wr_inc`` of the written
entries). A poisoned index never steers a request: its elements get no reads.

**Cycle bound.** Let S be the slots a command needs for its indices: index
reads ceil(n/4), source reads after the coalescing above (scatter: R =
ceil(n/L)), destination reads (gather: the tail; scatter: merge reads not
forwarded), writes (one per write unit). Alone on the engine with the
scrubber running, a gather or scatter takes at most
S + ceil((S + 24) / (SCRUB_INTERVAL - 1)) + 24 cycles from the CMD_HI
acknowledge to DONE: the port idles at most 24 cycles in the whole command
(start, the first index response, the last write's pipeline, status), and
the scrubber takes one slot per SCRUB_INTERVAL cycles of the command's whole
duration T = S + k + 24, so its k slots satisfy k <= ceil(T /
SCRUB_INTERVAL), which the term above bounds.

The unit's sequencing state (context, slice control, budget, walk position,
request register, forwarding tags, queue pointers and counts, the fields
that pace the assembly, stage valids, poison and aborted bits) is in TMR
registers. Queue payloads (decoded index entries, source words, responses,
descriptors, forwarding words) are plain flops with one parity bit per
entry, checked where the entry is read. A parity error aborts the command
as an uncorrectable read does: the write unit that holds the entry (for an
index or source entry, the unit the poisoned word would cut; for a
response, descriptor or forwarding word, the unit that takes it) becomes the
marker, earlier units are written, the code is GS_PARITY, and each entry
found is counted in GS_PARITY. The merge buffer and the gather assembly
words are plain flops without a code.

Dot accumulators
----------------

Each channel's 48-bit partial sum is data held across steps and slices, so it
sits in plain flops with a Hsiao (55,48) code of its own: 7 check bits, data
columns the 35 weight-3 values of 7 bits ascending, then the first 13 weight-5
values (all odd, so an even non-zero syndrome is a double error). A shorter
code than the pool's (72,64) saves a check bit per channel.

::

   DEC             EX1                          EX2                ENC
   one-hot read    select channel's word,       sum terms, bias    store the sum
   select of the   syndrome, correct one bit;   and the corrected  (result_enc_q)
   dot step's      or forward the EX2 sum or    running sum        with fresh
   channel (zero   the ENC copy                                    check bits
   at a first
   step)

- The running sum is read and corrected in EX1 and registered into EX2, so
  the EX2 carry-save sum starts from flops and no corrector stands in series
  with it. No cycle is added: the step's entry still leaves ENC two cycles
  after its last response.
- The sum is written back from the ENC flops with check bits computed there.
  The two steps ahead of EX1 may not have reached the store: their sums are
  forwarded (the EX2 sum, the newest, else the ENC copy), unchecked because
  they are fresh. Only a stored word is checked.
- A correctable word is used corrected and the corrected sum is what goes
  back; ``dp_fe_acc_corr_o`` pulses once (DATA_ECC [31:0]).
- An uncorrectable word makes its step the abort marker ``{write 0, last 1,
  aborted 1}``: the command's one write never happens, the abort carries
  ACC_ECC and ``dp_fe_acc_uncorr_o`` pulses once (DATA_ECC [63:32]); later
  steps of the command are dead, as after a poisoned operand. A poisoned
  operand in the same step names the abort UNCORRECTABLE (the pool counts
  that read); the word is still counted.
- Steps of a command already aborted read the word but count nothing: the
  same word would count at every remaining step.
- A word is checked on every use, that is at every step of its dot product,
  so it rests unchecked at most from one step of the channel to its next (one
  wait between slices at the longest). No periodic pass is added.

``iv_lane_dp`` synthesized alone (Yosys ``synth``, CHANNELS = 8): 1,225 flops,
was 1,886 with the accumulators in TMR.

TMR
---

``iv_tmr_reg`` holds three copies with ``keep`` attributes, a majority voter,
and reloads every copy each cycle (next value when enabled, voted value
otherwise), so one upset is gone a cycle later. Its mismatch output is high in
any cycle the copies disagree; the front end counts such cycles. Used for the
scheduler's sequencing state (not for command fields, which the FIFO head
holds), FIFO pointers and counts, windows and lock bits, the
sequencer's and the gather/scatter unit's control state, the write queue's
entry control, the datapath's valids and poison bits, and
the front end's window and page state.

Upsets
------

The fault model is one upset at a time: a single flipped bit in a pool word,
a FIFO entry half, or one copy of a TMR register, repaired before the next
one arrives.

=============================  =============================================================
upset                          behaviour
=============================  =============================================================
pool word, one bit             corrected on every read (command, scrub, bus); the fix queue
                               writes the corrected word back; ECC_CORR counts it; results
                               are unaffected. The scrubber reaches every word within a sweep.
pool word, two bits            uncorrectable: a command operand aborts the command
                               (UNCORRECTABLE), a scrub read is logged in SCRUB_ERR and raises
                               the fault IRQ, a pool window read gets ERR_O. Never written
                               back; the next write of the word (command or bus) replaces it.
FIFO entry, one bit per half   in the command store: corrected on its refill into the head
                               register, which is loaded clean; in the head register: the head
                               is dirty for one cycle (no start decision) and corrected in
                               place. Executed as pushed; FIFO_CORR counts the entry once per
                               correction (one for both halves of a refill).
FIFO entry half, two bits      in the store or the head register: the refill loads the word as
                               stored, head_ecc_err and dirty stay set; CMD_ECC: the command is
                               rejected, nothing is written, the channel halts; RESUME or FLUSH
                               continue.
dot accumulator, one bit       corrected where the next step reads it, the corrected sum
                               stored back; DATA_ECC [31:0] counts it; the result is exact.
dot accumulator, two bits      ACC_ECC: the command aborts at that step before its one write,
                               the channel halts; DATA_ECC [63:32] counts it.
TMR register, one copy         outvoted at once, every copy reloaded from the vote (or the next
                               value) at the next edge; one TMR_MISMATCH count and the fault
                               IRQ's TMR bit; no other effect.
TMR register, two copies       outside the fault model (two copies of one bit in one cycle):
                               the vote takes the flipped value and all copies reload it, as
                               if the register had been written. Counted once like a single
                               upset. What follows depends on the
                               register (see below); the top-level fault tests document it.
=============================  =============================================================

Two copies flipped together turn the register's value into another legal
value of its type: a window limit or base changes the next start check, a
round-robin pointer changes only the order of service, a FIFO level or
pointer can lose or replay a queued command, a channel state or credit count
can stop a channel. Illegal encodings fall into the state machines' default
branches (a channel state goes idle). No bound on such effects is claimed:
TMR covers single upsets between two clock edges.

10. Unit interfaces
===================

:doc:`interfaces` lists every unit's ports.

11. Verification
================

:doc:`verification` is the test plan.
