=================
Verification plan
=================

Tests are written from the specification by engineers who did not write the
unit under test. Expected values come from the Python reference model
(``tests/model/iv_model.py``), an independent Hsiao implementation
(``tests/model/hsiao.py``) or NumPy, never from the design. Every test runs on
Verilator with assertions on, from random initial flop values (``--x-initial
unique``, fixed seed), on a fixed cocotb seed, under a cycle watchdog. All of
it runs in ``make test``.

Levels
======

==================  =========================================================  ======================================
level               what                                                       where
==================  =========================================================  ======================================
unit                one unit, behavioural neighbours in cocotb                 ``tests/unit/test_*.py``
top                 the whole block through Wishbone, model scoreboard         ``tests/top/test_top.py``
fault               TMR, command FIFO and data store upsets at the top level   ``tests/top/test_faults.py``
assertions          bound checkers on every unit and the top                   ``rtl/sva/*_checker.sv``
static              Verilator -Wall, slang, Verible format, Yosys elaboration  ``make lint``, ``make elab``
==================  =========================================================  ======================================

Unit tests
==========

==================  ======================================================================
unit                checks
==================  ======================================================================
SECDED              every single-bit error at all 72 positions corrected with its
                    syndrome; every double-bit pair detected, never miscorrected; the
                    encoder against the Python Hsiao code
port arbiter        one grant a cycle, priority order, work conservation, nothing but
                    init before zeroize ends, scrub and bus bounds, also with
                    gather/scatter commits from held words refilling the write
                    queue whenever no bus request stands (in every cycle allowed,
                    and beside fix-queue bursts); a control without that hold, in
                    which the bus waits past its bound
scrubber            sweep period below 40,000 cycles at SCRUB_INTERVAL = 64 with the
                    port loaded every cycle; due-to-grant within 8; logging
fix queue           stale corrected word never overwrites a newer write; full drop
pool                read latency, correction and detection of flipped macro bits,
                    stale flag, zeroize
TMR                 a flipped copy voted away and repaired, mismatch pulse, no change
                    without enable
command FIFO        level, full, empty, flush against a Python queue; payload ECC;
                    write-back of a corrected head; one FIFO_CORR report per
                    corrected entry (at write-back or pop, none when flushed)
group checker       every rule against the model, random and edge ranges, windows,
                    locks, the pool window query; candidates picked back to back
                    with the decode a cycle ahead of the check; gather and scatter
                    ranges (s elements, count x 16-bit indices, s = 0) and overlap
scheduler           start and slice round-robin fairness, halting, RESUME, FLUSH,
                    abort, retirement events, in-order commands; reservations: a
                    waiting command is not overtaken, waiters start by age;
                    aborts from the gather/scatter unit, scatter write increments,
                    sticky flags and the FLAG event only for a newly set flag;
                    STATE against the FIFO level in every cycle, with head refills
                    of five to nine cycles (``state_waiting_while_queued``: WAITING
                    after a retirement, a zero-count command and a RESUME with
                    commands behind, a FLUSH with a push in its cycle, a push in
                    the cycle the only entry retires)
access sequencer    read streams of every operation kind, slices, preload switch,
                    credits, abort; hand-over of gather/scatter slices
gather/scatter      against the model and NumPy at three configurations: every
unit                directed index shape (identity, random, all-equal, alternating
                    words, index s and s - 1, all out of range, s = 0, count 1,
                    partial tails, duplicates), slot count S and the idle bound
                    with the port free, grant stalls, double-bit upsets and their
                    cut, slices resumed exactly, scheduler aborts, random mixes;
                    no credit taken while a pool window request stands, beside
                    back-to-back window requests (``window_requests_hold_commits``:
                    scatters alternating between two words, gathers from one
                    source word, random commands on two channels)
lane datapath       every operation on both widths against the model with extreme
                    operands, scalar forms, dot at full pool length against NumPy,
                    tail merge at every partial length, poison
write queue         order, entries without writes, credits, retire events; the
                    second input, write increments and flag events
==================  ======================================================================

Top-level tests
===============

* Kernels: the 512-element dotproduct and axpy kernels of *Zoozve*
  (section "Experiment and Evaluation") on all eight channels at once, int8
  and int16; shared read-only sources, one destination per channel guarded by
  its write window; every pool word and status word against the model, dot
  and axpy also against NumPy.
* Random command streams on fixed seeds on all channels, gather and scatter
  among them, scrubber running, random pool window traffic between commands,
  random single-bit upsets in the macro models.
* Bad input: every rejection code (gather and scatter RANGE, OVERLAP and
  scalar form among them), every Wishbone ERR case, halting, RESUME, FLUSH.
* Corner cases: preemption while another channel reads the destination (the
  reader waits on the hazard); a waiting reader not overtaken by the writer
  channel's later commands; a double-bit upset in a dot operand; reset with
  eight commands in flight; bus requests during and right after reset.
* Gather and scatter (``gs_tb``), every result against the model and NumPy:
  gather index s - 1 and s, all indices out of range, s = 0, count 1 and
  partial tails at both widths; scatter with all indices equal, duplicates
  interleaved with other indices, out-of-range elements, whole words without
  a merge read and the forwarding window; concurrent scatters on several
  channels; a gather and a scatter preempted while another channel waits on
  their destination; double-bit upsets in an index, a source and a scatter
  destination word (the WRITTEN cut of the specification); the FLAG
  interrupt and CLEAR_FLAGS.
* Targets, measured and asserted: element-wise 3R+24 and dot 2R+24 from push
  acknowledge to DONE IRQ; the gather/scatter bound S + ceil((S + 24) /
  (SCRUB_INTERVAL - 1)) + 24 for identity, random and all-equal indices at
  both widths, every case gating (at the second parameter set the int8
  random scatter, the most slots, over three scrub phases); 400 cycles
  between slices with eight channels saturated, also with a mix of
  random-index int8 scatters, gathers and adds; scrub sweep below 40,000
  cycles.
* Second parameter set (CHANNELS = 3, NREG = 1024, SLICE = 5, FIFO_DEPTH =
  2, SCRUB_INTERVAL = 16, ``params_tb``): the kernels at both widths, a short
  random stream against the parameterised model, the gather/scatter bound
  at R = 256, and the element-wise and dot product bound
  (``test_params_latency_targets``): ADD, SUB, MUL and AXPY at both widths
  for R = 512 in place, R = 512 with both sources one group, R = 256 and a
  partial tail at R = 341; dot product at R = 512 and R = 256 at both
  widths. Each from push acknowledge to DONE IRQ against max(figure, S +
  ceil((S + 24) / 15) + 24) (figure 3R + 24, dot 2R + 24; S = 3R, 2R with
  both sources one group, dot 2R); results against NumPy and the model.
* STATUS polling (``status_poll_tb``, both parameter sets): STATUS read in
  every cycle (back-to-back pipelined reads) on one channel, then
  round-robin on up to four channels at once, across a command retiring
  with others queued, zero-count commands with commands behind them, a
  rejected command's halt with commands queued and its RESUME (in the cycle
  after a read first shows HALTED, and later with a full FIFO), and a FLUSH.
  Every read: STATE one of the five; FIFO_FULL exactly at FIFO_LEVEL =
  FIFO_DEPTH; never idle with FIFO_LEVEL non-zero, never waiting, active or
  aborting with FIFO_LEVEL zero (the running command stays at the FIFO head
  until it retires); FIFO_LEVEL within the model's levels six cycles either
  side, and halt, idle, waiting and active as the model says where it holds
  still over those cycles. A retirement or RESUME with commands queued that
  was not polled across fails the test. The final registers and pool against
  the model.
* Pool window bound (``window_bound_tb``, both parameter sets, the top
  checker's bus assertions on): pool window reads, each issued in the cycle
  after the previous response, beside int8 and int16 scatters whose indices
  alternate between two destination words, gathers whose elements share a
  held source word over many destination registers (alone and beside an
  int8 ADD), and twelve seeded rounds of a scatter (alternating, few-word,
  random, all-equal and run index patterns) on one channel with an ADD or a
  DOT on another. Every read within 1 + 16 + 3 = 20 cycles of its acceptance
  (request flop, bus grant bound, read), measured by the testbench and
  printed with ``make test``'s figures; every result against the model, the
  gather and scatter destinations against NumPy.

Fault tests
===========

``tests/top/test_faults.py``, with the assertions on:

* TMR campaign: during random streams on all channels (gather and scatter
  among them), one copy of a random bit of a random TMR register of every
  unit flipped mid-cycle every 3 to 20 cycles (a dense run every 3 to 6);
  each flip voted away and repaired at the next edge; every register and
  status word against the model, no command hung (cycle watchdog),
  TMR_MISMATCH equal to the number of flips, the fault interrupt raised.
* Command FIFO payload (``fifo_payload``): on a halted channel, single-bit
  flips in the command store rows of queued entries behind the head and in
  the head register corrected at the head, executed as pushed and counted in
  FIFO_CORR; double-bit flips in one half give CMD_ECC, nothing written, the
  channel halted, RESUME or FLUSH continue.
* Data stores (``data_stores``, ``tests/top/store_tb.py``), every outcome
  from the model:

  - command store rows of four channels with full FIFOs and running heads:
    single-bit flips (data and check bits, both halves, one entry in both)
    execute as pushed and count in FIFO_CORR; a double-bit flip in one half
    gives CMD_ECC when its entry reaches the head, the channel halts, RESUME
    runs the rest;
  - one bit of a stored entry of each gather/scatter queue (index, source,
    response, descriptor, forwarding word) flipped while the command runs
    alone: GS_PARITY with the model's WRITTEN cut (the write unit that needs
    the entry), ERROR IRQ, halt, the GS_PARITY counter, no fault IRQ; RESUME
    runs the command whole against NumPy;
  - a 512-element dot product preempted by seven channels: one bit (data or
    check) of its partial accumulator flipped between slices gives the exact
    result (NumPy) and DATA_ECC[31:0]; two bits give ACC_ECC, nothing
    written, halt, DATA_ECC[63:32]; RESUME runs it exact.
* Two copies of one TMR register flipped in one cycle (a window limit, a
  FIFO level, the round-robin pointers, a sequencer slice counter and the
  credit count): the vote takes the wrong value, as the specification says;
  each test asserts what follows (no deadlock, no write outside the running
  command's destination) and lists the assertions that the wrong vote is
  expected to break, with the reason; any other assertion fails the test.

sram_edac
=========

``tests/sram_edac/test_sram_edac.py`` (``edac_tb``) and the corner bench
``tests/sram_edac/test_sram_edac_corners.py`` (``edac_corner_tb``) run the
companion block against ``sram_edac_model.py`` (a transactional model written
from the block's specification: Hsiao code, request order, posted writes, RMW,
policies, counters, logs, interrupts, diagnostics, protection, scrub walk) and
the asynchronous SRAM model ``sram_async_model.sv`` in the bench top
``sram_edac_bench.sv``. The SRAM model checks every cycle, against the TIMING
the bench programmed: no OE/WE overlap, one chip select, a chip select under
every strobe, address and chip select stable during a strobe, SETUP cycles
before it and HOLD after it, write data driven and stable SETUP + WRWIDTH
cycles before the rising edge of ``we_n`` and HOLD after, ``we_n`` low for
WRWIDTH, no drive while ``oe_n`` is low or within HOLD + TA_RW cycles after it
rises (the HOLD in force as the read ended), data driven only from a write's
setup to the end of its hold (exactly SETUP drive cycles before each strobe),
TA_BANK idle cycles between banks. The turnaround and bank checks run across
reset: a read strobe that ends while the checks are off (the bench turns them
off with every reset), or rises again before the next clock edge, was cut by
reset; it owes no HOLD and its cut cycle counts as a strobe cycle. An
event-driven check (violation kind 15) judges the instant a strobe rises: no
address, chip-select or driven data or check-bit change in that instant, in
operation and at reset, except at HOLD = 0 at a clock edge in operation (the
next setup starts there). Read data is valid only from the RDWAIT-th strobe
cycle (the capture point) to the end of the strobe. A violation counter is
read at every checkpoint. The bench draws the SRAM's power-up contents
(Verilator gives an unpacked array one random value for all its words). Banks
of more than 2^12 words fold onto 2^12 words with a tag per word; a read of a
word stored under another address is a violation, and the tests choose
addresses that do not alias. The bound checkers of the simulation file list
are on.

=========================  ==========================================================
test                       checks
=========================  ==========================================================
register map               every register's reset value, every register written at
                           random and read back, read-only, W1C, reserved bits, field
                           ranges, unmapped, misaligned and partial-SEL ERR_O, unmapped
                           banks on the memory port, SEL = 0 writes reach no pin
random traffic             reads, full, partial, SEL = 0 and unmapped requests with
                           random gaps, register traffic during bursts, configuration
                           changes (policy, IRQ enable and clear, LOG_CLEAR, protection,
                           diagnostic arms, TIMING) between bursts, TIMING changed
                           during bursts, planted upsets
single / double upsets     random single-bit upsets corrected, counted, logged and
                           written back (WB_EN on and off); double-bit upsets under each
                           (UNCORR_ERR, WB_EN) for reads and RMW
counter saturation         CORR, UNCORR and WP_LOG at 0xFFFF, LOG_STATUS.3 (counters
                           preloaded through the hierarchy)
scrub under load           64 words every 32 cycles at the minimum timing with full bus
                           load elsewhere: walk order, every read within W (14) of
                           falling due, the range within (N - 1) x interval + W +
                           T_SCRUB = 2,035 cycles, corrections written back, a range
                           change at the wrap, passes
scrub interval starvation  SCRUB_INTERVAL 16 at the reset TIMING (a clean scrub read,
                           T_RD + 1 = 31 cycles, outlasts the interval): a read 300
                           cycles after enable answered within the response bound,
                           every scrub read within W of falling due, a pass completed
short scrub intervals      SCRUB_INTERVAL 16 to beyond T_SCRUB at three timings (reset,
                           HOLD 2, HOLD 0), each scrub read correcting an upset, under
                           corrected bus reads, partial writes (parked behind the
                           reads' write-backs at HOLD = 0), posted writes and bank
                           switches: each response within the bound, each scrub start
                           within W, scrubbing progresses (reads and a pass at every
                           interval)
scrub policies             WB_EN and UNCORR_ERR off, a range across a bank boundary,
                           SCRUB_START above SCRUB_END, status while disabled
write protection           both ranges, inclusive bounds, enables, every write kind, reads
                           allowed, unmapped first, WP_LOG/WP_LAST, WPROT interrupt
diagnostics                XOR mask and override on posted and partial writes, taken
                           once, not by write-backs, SEL = 0 or refused writes, nor by an
                           RMW whose read is uncorrectable; DIAG_LAST_CB; disarming
bank switching             alternating banks at TA_BANK = 0, 1, 3, 7
timing sweep               ten TIMING settings: random traffic under the SRAM checks, and
                           read latency, back-to-back read spacing, posted-write and
                           partial-write latency in cycles against the targets (partial
                           write gated where 2 HOLD + WRWIDTH + TA_RW <= 5 + RDWAIT),
                           recorded in ``targets.txt``; at WBUF_DEPTH = 1 an ordinary
                           test asserting the back-to-back figure exactly as max(T_RD,
                           3 + SETUP + RDWAIT) in each setting (the known miss where
                           HOLD < 2)
reset in operation         reset with posted writes and reads in flight, at random and
                           in a write's strobe (HOLD 0, 1, 2) or a read's (HOLD 0, 1):
                           pins inactive in reset, no stale response, no pin write
                           afterwards, no address, chip-select or data change as the
                           strobe rises, each word old or new (one may be cut), reset
                           values, operation after
read cut by reset          TIMING at its reset value; a read cut by a one- and a
                           two-cycle reset in its first, a middle and its last strobe
                           cycle, then a request taken in the first cycle out of reset:
                           a posted write drives its data at least TA_RW idle cycles
                           after the cut read's last ``oe_n``-low cycle, nothing driven
                           between, the right word stored; with BANKS > 1, a read cut
                           on bank 1 then a read of bank 0, at least TA_BANK cycles
                           with every chip select high; measured on the pins (9 and 10
                           idle cycles), the SRAM model's checks clean
random initial state       reads of never-written words (power-up contents) under both
                           UNCORR_ERR settings
write-back hazards         a correctable read followed at once by a write, partial write
                           or read of the same or another word, HOLD = 0 (parked) and
                           HOLD > 0; CYC dropped with responses outstanding
interrupt timing           irq outputs change two cycles after the accepting cycle of
                           an IRQ_ENABLE or IRQ_STATUS write
TMR upsets                 one copy of a random bit of a random TMR register flipped
                           every 3 to 20 cycles during traffic and scrubbing: results as
                           without upsets, TMR_MISMATCH equal to the number of flips
result waits in its slot   corner, WBUF_DEPTH 4, four HOLD = 0 settings, back to back:
                           a read (correctable in two trials of three: its write-back
                           parks the next read), a second read, zero to three requests
                           answered at decode (SEL = 0, unmapped, protected), a third
                           read; its result held in its slot and answered in order;
                           responses, log and SRAM against the model
scrub at an idle boundary  corner: single reads at every offset around a scrub read's
                           due time, so a bus request meets a due scrub read at an idle
                           boundary; the bound checker's ``a_scrub_before_head``
                           asserts the scrub read goes first
=========================  ==========================================================

Every response is scoreboarded in bus order; posted writes and decode refusals
must answer in the cycle after acceptance or after the earlier response,
register accesses in the cycle after acceptance. The table holds 21 tests: the
19 of ``edac_tb`` run at (ADDR_W, BANKS, WBUF_DEPTH) = (19, 2, 2), (10, 4, 4)
and (10, 1, 1) (groups ``defaults``, ``wide``, ``narrow``), the corner bench's
2 at (10, 2, 4) (group ``depth4``), each set from its own random initial
state. ``test_sram_edac_model.py`` tests the model: the column rule,
correction of every single and detection of every double error of a few words,
the policies, protection and the scrub walk. Not tested here: a scrub read
pending when SCRUB_EN is cleared, same-cycle races (an error logged in the
cycle of a LOG_CLEAR write, a DIAG_CTRL write in the cycle of a use), upsets
of the pin and response flops.

Cover points
============

Assertions at the top (``iron_vector_checker``) hold in every top-level test:
one grant a cycle, the scrub and bus bounds, the write queue granted at most
its depth in one bus wait (and asking for nothing after that), zeroize first,
every command read inside its channel's ranges, every result write inside its
own vd and outside every other active command's ranges, and the start decision
within 3 cycles.
Every bound checker arms its assertions through the shared reset-seen guard
``iv_sva_arm``: only once a clock edge has seen the reset, so random state
before the first reset fires none, whatever order a testbench uses.

Named cover properties in the bound checkers and in ``iv_cover_points``
(bound into ``iron_vector``; simulation file list only) are the plan's cover
points; ``make coverage`` reads their hit counts from Verilator's coverage
data.

Coverage (``make coverage``)
----------------------------

``make coverage`` runs the ``make test`` suite once more with
``IV_COVERAGE_DIR`` set. The runner then adds ``--coverage-line
--coverage-user`` to every build, lets runs of one configuration (toplevel,
sources, parameters, options) share one build, and has every run write its
own data file (``+verilator+coverage+file+``). ``tests/coverage/report.py``
merges the files with ``verilator_coverage --write`` and judges the result.
It fails on a figure under 90% in either block, an unhit or unbuilt cover
point of the table below, a run whose data file is missing, or a failed test.

How the figures are computed:

* Files: per block, the synthesizable RTL of its synthesis file list less
  the excluded files below: the engine (``rtl/iron_vector.f``) and sram_edac's
  own units (the ``sram_edac*.sv`` files of ``rtl/sram_edac.f``). The shared
  ``iv_tmr_reg`` and ``iv_reset_sync`` count once, in the engine's figures,
  with their hits from both blocks' tests. Bound checkers,
  ``iv_cover_points``, testbench tops, the SRAM macro models and the
  asynchronous SRAM model are not counted.
* Gates: each block's line and branch totals are gates of their own; both
  blocks must pass both, and the report prints both. ``report.py DATA OUT
  --block sram_edac`` judges one block alone (the cover-point table below is
  the engine's and is then not judged).
* Points: Verilator 5.052's own coverage points, by the type it gives them
  (``verilator_coverage --filter-type`` names the same types). Type ``line``
  is one point per statement block: a process body, a case item, the arm
  of an ``else if`` chain. Type ``branch`` is one point per arm of an
  ``if``/``else`` (an absent ``else`` is an arm too) and per arm of ``?:``
  (``cond_then``, ``cond_else``). Case items are line points, so they count
  in the line figure.
* A point is one source position (file, line, column, type, kind). Its hits
  are summed over instances, parameter sets, builds and runs; a point is
  covered with one hit or more. Line (branch) coverage is the number of
  covered line (branch) points over all line (branch) points.
* Check: the report writes the points with instances folded into one data
  file and fails unless ``verilator_coverage --annotate`` prints the same
  totals in its summary.
* Cover points: the data's user points (type ``user``), summed by label over
  instances and runs. A row ending in ``*`` stands for the bins it names; the
  report checks their number. Generate-loop copies of one cover share a
  point in Verilator's data, so each bin is a cover of its own.

Figures
-------

Measured by one complete ``make coverage`` run of the whole suite in a
clean-clone ``.ci/run`` on this revision's RTL (every cover point of the table
below hit):

==============================  ===============  ===============
file                            line             branch
==============================  ===============  ===============
``iv_gs_fifo.sv``               2 / 2            15 / 16
``iv_gs_unit.sv``               76 / 76          157 / 162
``iv_lane_dp.sv``               66 / 69          48 / 50
``iv_frontend.sv``              81 / 81          47 / 48
every other synthesized file    100%             100%
total                           401 / 404 99.3%  481 / 490 98.2%
==============================  ===============  ===============

sram_edac in the same run: 133 / 133 lines and 186 / 186 branches.

sram_edac, measured by its tests alone (``IV_COVERAGE_DIR=<data>
python3 -m pytest -n 2 tests/sram_edac``, then ``report.py <data> <out>
--block sram_edac``) on the RTL as landed: every line and branch of its
units covered.

==============================  ===============  ===============
file                            line             branch
==============================  ===============  ===============
``sram_edac_regs.sv``           66 / 66          70 / 70
``sram_edac_mem_port.sv``       21 / 21          30 / 30
``sram_edac_seq.sv``            31 / 31          74 / 74
``sram_edac_scrub.sv``          8 / 8            8 / 8
``sram_edac_enc.sv``            2 / 2            2 / 2
``sram_edac_dec.sv``            5 / 5            2 / 2
total                           133 / 133 100%   186 / 186 100%
==============================  ===============  ===============

Without the corner bench (``tests/sram_edac/test_sram_edac_corners.py``)
one branch is unhit, 185 / 186: a read's result stored in its slot and
answered later from there, which needs a four-entry queue, HOLD = 0, a
write-back that parks the next read and two requests answered at decode
ahead of the third read. The corner bench's ``test_read_result_waits_in_slot``
makes that sequence.

Exclusions
----------

Each exclusion is a ``verilator coverage_off``/``coverage_on`` region or a
listed file (``EXCLUDED_FILES`` in the report script) and carries its
reason. None hides logic that a test could reach.

==========================  ==============  ===============================================
what                        kind            reason
==========================  ==============  ===============================================
``rtl/iv_pkg.sv``           listed file     types and constants; its one function builds
                                            the Hsiao table at elaboration (a constant),
                                            never at run time
``rtl/sram_edac_pkg.sv``    listed file     the same for sram_edac: types, constants and
                                            the function that builds the Hsiao column
                                            table at elaboration (a constant)
==========================  ==============  ===============================================

``rtl/iv_sram_wrap.sv`` (macro instances chosen at elaboration),
``rtl/iv_simd_mul.sv`` (continuous assignments only) and ``rtl/sram_edac.sv``
(parameter checks, the units' instances, one continuous assignment) carry no
line or branch point at all; the report requires exactly that
(``NO_POINT_FILES``).

Cover-point table
-----------------

Hit counts are summed over every instance and run. "Where" names the test
group (``tests/top``) or unit test that hits the point.

====================================  ==============================================  ==========================
cover point                           meaning                                         where
====================================  ==============================================  ==========================
c_cmd_*                               28 bins: a command decided (started or          top directed, random,
                                      rejected), one bin per opcode x EW x form:      bad_input_corners
                                      c_cmd_<add|sub|mul|axpy|dot|gather|scatter>
                                      _<int8|int16>_<vv|sf> (sf: scalar form)
c_err_illegal                         a channel halted with ILLEGAL                   top bad_input_corners
c_err_range                           ... with RANGE                                  top bad_input_corners
c_err_window                          ... with WINDOW                                 top bad_input_corners
c_err_overlap                         ... with OVERLAP                                top bad_input_corners
c_err_uncorrectable                   ... with UNCORRECTABLE                          top bad_input_corners
c_err_cmd_ecc                         ... with CMD_ECC                                faults fifo_payload
c_err_gs_parity                       ... with GS_PARITY                              faults data_stores
c_err_acc_ecc                         ... with ACC_ECC                                faults data_stores
c_wb_err_sel                          ERR_O: SEL not all ones                         unit frontend
c_wb_err_align                        ERR_O: misaligned address                       unit frontend
c_wb_err_chan_missing                 ERR_O: channel page of a missing channel        unit frontend
c_wb_err_chan_offset                  ERR_O: unmapped channel-page offset             unit frontend
c_wb_err_glob_offset                  ERR_O: unmapped global-page offset              unit frontend
c_wb_err_pool_range                   ERR_O: pool window address past NREG            unit frontend
c_wb_err_chan_readonly                ERR_O: write to a read-only channel register    unit frontend
c_wb_err_glob_readonly                ERR_O: write to a read-only global register     unit frontend
c_wb_err_locked                       ERR_O: window write while LOCK is set           unit frontend
c_wb_err_full                         ERR_O: push to a full FIFO (FIFO full on push)  unit frontend, top
c_wb_err_window_write_in_range        ERR_O: pool window write into an active range   unit frontend
c_wb_err_window_read_uncorrectable    ERR_O:     unit frontend
                                      pool window read of an uncorrectable word
c_dbe_vs1                             double-bit upset in a vs1 operand read          top bad_input_corners
c_dbe_vs2                             ... in a vs2 operand read                       top bad_input_corners
c_dbe_vd_tail                         ... in a destination (tail merge) read          top
c_dbe_gs_source                       ... in a gather/scatter source word             top gather_scatter
c_dbe_gs_index                        ... in a gather/scatter index word              top gather_scatter
c_dbe_gs_merge                        ... in a scatter destination (merge) word       top gather_scatter
c_tmr_cmd_fifo                        a TMR mismatch in a command FIFO                faults tmr_campaign
c_tmr_scheduler                       ... in the scheduler                            faults tmr_campaign
c_tmr_group_checker                   ... in the group checker                        faults tmr_campaign
c_tmr_access_seq                      ... in the access sequencer                     faults tmr_campaign
c_tmr_lane_dp                         ... in the lane datapath                        faults tmr_campaign
c_tmr_write_queue                     ... in the write queue                          faults tmr_campaign
c_tmr_gs_unit                         ... in the gather/scatter unit                  faults tmr_campaign
c_mismatch                            a TMR register's vote mismatch (unit)           unit TMR
c_preempt_waiting_reader              a command preempted mid-command (slice ends,    top bad_input_corners,
                                      not all issued) while another channel waits     gather_scatter
                                      on a hazard
c_reset_eight_in_flight               reset with eight commands queued or running     top bad_input_corners
c_gs_index_at_length                  a gather index word holding an index equal to   top gather_scatter
                                      s (source length)
c_gs_scatter_all_equal                a scatter retired whose index words all hold    top gather_scatter
                                      one value
c_gs_slice_rollover                   a gather/scatter slice ends before its          top gather_scatter
                                      command (at the top)
c_gs_slice_end                        the same, in the unit's checker                 unit gs, top
c_gs_fwd_*                            7 bins: c_gs_fwd_<d>, a scatter write unit to   top gather_scatter
                                      the word of the write unit d = 1 to 7 back on
                                      the same channel (the forwarding window's
                                      distance d)
c_gs_merge_read                       a scatter run that reads its old word           top gather_scatter
c_gs_abort                            a gather or scatter aborted by an               top gather_scatter
                                      uncorrectable word
c_scrub_cmd_collision                 a due scrub read and a command read want the    top
                                      port in one cycle
c_scrub_gs_collision                  a due scrub read and a gather/scatter read in   top gather_scatter
                                      one cycle
c_scrub_waits                         a due scrub read waits for the port             top
c_scrub_wrap                          the scrub address wraps                         unit scrubber
c_bus_waits                           a pool window access waits for the port         top
c_fix_full_drop                       a correctable read dropped by a full fix        unit fix queue
                                      queue (fix queue full)
c_fix_stale_drop                      a fix entry dropped by a newer write            unit fix queue
c_hazard_wait                         the group checker answers WAIT (hazard)         unit group checker, top
c_reject_illegal                      a rejection with ILLEGAL                        unit group checker
c_reject_range                        ... with RANGE                                  unit group checker
c_reject_window                       ... with WINDOW                                 unit group checker
c_reject_overlap                      ... with OVERLAP                                unit group checker
c_reject_cmd_ecc                      ... with CMD_ECC                                unit group checker
c_reject_gs_range_scalar              a gather/scatter RANGE from s                   unit group checker
c_reject_gs_overlap                   a gather/scatter OVERLAP                        unit group checker
c_sched_abort                         a command aborted by an uncorrectable operand   unit scheduler
c_sched_resume                        a halted channel resumed                        unit scheduler
c_sched_flush                         a halted channel flushed                        unit scheduler
c_sched_flag_event                    a sticky flag newly set (FLAG event)            unit scheduler
c_seq_switch                          a slice switch to a preloaded context           unit access sequencer
c_seq_continue                        a slice continued with no preload               unit access sequencer
c_dp_scalar                           a scalar-form step                              unit lane datapath
c_dp_same_source                      a step with vs1 equal to vs2                    unit lane datapath
c_dp_tail_merge                       a partial last register merged                  unit lane datapath
c_dp_poison                           a poisoned step                                 unit lane datapath
c_corrected_at_pop                    a corrected FIFO head reported at its pop       unit command FIFO
====================================  ==============================================  ==========================

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs under ``tests/formal/<unit>/`` in
parallel (``tests/formal/run_formal.py``, one proof per ``.sby`` file, 420 s
each) and prints one line per property: PASS only for an unbounded proof
(``abc pdr``, or ``smtbmc`` k-induction with basecase and induction both
passing), FAIL for a counterexample from reset, UNKNOWN for an induction
that does not close, a time-out or a tool error. Anything but all-PASS
fails the target. Each wrapper (``*_formal.sv``) instantiates the unit,
drives its inputs freely, assumes the environment below and asserts the
properties as immediate assertions; every proof starts in reset. The
concurrent SVA twins are in the unit's bound checker, marked with the
property they twin, and run in ``make test``.

Properties
----------

The table lists 64 properties, counted from the wrappers: the ``p_*``
assertion labels (those ``run_formal.py`` reads, one printed line each) in
``tests/formal/*/*_formal.sv`` outside the two sram_edac folders number 94,
less 30 ``p_inv_*`` strengthening labels (20 in the FIFO order proof, 5 in the
write queue proof, 5 in the write-queue premise proof). With sram_edac's 42
lines (its 31 properties below, the memory port's 11 printed by each of its
two proofs), ``make formal`` prints 136 property lines.

Result of the last complete ``make formal`` (a clean-clone ``.ci/run`` of this
revision's proofs, 8 cores beside a layout run): all 136 property lines PASS
in 265 s; the longest proof is the group checker's hazard proof.

=============  ===========================  ==========================================  =========================  ======
unit           property                     concurrent twin                             parameters, engine         result
=============  ===========================  ==========================================  =========================  ======
port_arb       p_one_grant                  a_one_grant                                 defaults, abc pdr          PASS
port_arb       p_grant_to_requester         a_grant_has_request                         defaults, abc pdr          PASS
port_arb       p_priority_order             a_priority                                  defaults, abc pdr          PASS
port_arb       p_init_only_before_done      a_init_only                                 defaults, abc pdr          PASS
port_arb       p_grant_fields               a_grant_fields                              defaults, abc pdr          PASS
port_arb       p_scrub_slot_within_bound    a_grant_bound (scrubber)                    defaults, abc pdr          PASS
port_arb       p_scrub_due_flag             a_due_output (scrubber)                     defaults, abc pdr          PASS
port_arb       p_bus_slot_within_bound      a_bus_bound (top)                           defaults, abc pdr          PASS
port_arb       p_no_take_while_window_req   a_no_take_while_window_req (gs unit)        defaults, abc pdr          PASS
port_arb       p_take_needs_credit          a_credit_when_avail (gs unit)               defaults, abc pdr          PASS
port_arb       p_bus_wait_wq_writes         a_bus_wait_wq_writes (top)                  WqDepth 8, k-induction     PASS
port_arb       p_bus_wait_wq_drained        a_bus_wait_wq_drained (top)                 WqDepth 8, k-induction     PASS
tmr_reg        p_vote_equals_reference      a_single_upset_voted                        WIDTH 8, abc pdr           PASS
tmr_reg        p_copies_agree               a_copies_agree_next                         WIDTH 8, abc pdr           PASS
tmr_reg        p_mismatch_exact             a_mismatch_exact                            WIDTH 8, abc pdr           PASS
write_queue    p_credits_not_below_zero     a_no_overflow                               WqDepth 8, k-induction     PASS
write_queue    p_credits_not_above_depth    a_no_credit_when_empty                      WqDepth 8, k-induction     PASS
write_queue    p_credits_account            a_credit_per_leave                          WqDepth 8, k-induction     PASS
write_queue    p_level_matches              a_level_matches                             WqDepth 8, k-induction     PASS
write_queue    p_no_credit_when_empty       a_no_credit_when_empty                      WqDepth 8, k-induction     PASS
write_queue    p_head_in_order              a_request_in_order                          WqDepth 8, k-induction     PASS
write_queue    p_retire_in_order            a_retire_in_order, a_retire_fields          WqDepth 8, k-induction     PASS
write_queue    p_tracked_stays_queued       (none)                                      WqDepth 8, k-induction     PASS
scrubber       p_request_at_due_time        a_due_timing                                defaults, abc pdr          PASS
scrubber       p_no_request_before_init     a_no_scrub_before_init                      defaults, abc pdr          PASS
scrubber       p_read_only                  a_read_only                                 defaults, abc pdr          PASS
scrubber       p_addr_walk                  a_address                                   defaults, abc pdr          PASS
scrubber       p_addr_in_pool               a_read_only                                 defaults, abc pdr          PASS
scrubber       p_due_flag                   a_due_output                                defaults, abc pdr          PASS
frontend       p_ack_err_exclusive          a_ack_err_exclusive                         defaults, abc pdr          PASS
frontend       p_response_only_for_request  a_response_outstanding                      defaults, abc pdr          PASS
frontend       p_response_bounded           a_twin_response_bounded                     defaults, abc pdr          PASS
frontend       p_err_partial_sel            a_twin_err_partial_sel                      defaults, abc pdr          PASS
frontend       p_err_unmapped               a_twin_err_unmapped                         defaults, abc pdr          PASS
frontend       p_err_locked_window_write    a_twin_err_locked_window_write              defaults, abc pdr          PASS
frontend       p_err_push_full              a_twin_err_push_full                        defaults, abc pdr          PASS
frontend       p_ack_register_ok            a_register_ok_gets_ack                      defaults, abc pdr          PASS
frontend       p_refused_no_side_effect     a_side_effect_on_accept                     defaults, abc pdr          PASS
frontend       p_push_not_full              a_push_not_full                             defaults, abc pdr          PASS
cmd_fifo       p_level_matches              a_level_is_pushes_minus_pops                FIFO_DEPTH 2, abc pdr      PASS
cmd_fifo       p_level_in_range             a_level_is_pushes_minus_pops                FIFO_DEPTH 2, abc pdr      PASS
cmd_fifo       p_full_flag                  a_full_flag                                 FIFO_DEPTH 2, abc pdr      PASS
cmd_fifo       p_pointers_match_level       (none)                                      FIFO_DEPTH 2, abc pdr      PASS
cmd_fifo       p_push_full_refused          a_no_push_when_full                         FIFO_DEPTH 2, abc pdr      PASS
cmd_fifo       p_head_valid_needs_level     a_valid_needs_entries                       FIFO_DEPTH 2, abc pdr      PASS
cmd_fifo       p_head_valid_within_refill   (none)                                      FIFO_DEPTH 2, abc pdr      PASS
cmd_fifo       p_pop_order                  a_raw_head_in_order, a_fixed_head_in_order  FIFO_DEPTH 2, k-induction  PASS
group_checker  p_start_sources_clear        a_start_no_hazard                           CHANNELS 3, k-induction    PASS
group_checker  p_start_dest_clear           a_start_no_hazard                           CHANNELS 3, k-induction    PASS
group_checker  p_no_overtake_reserved       a_start_no_hazard                           CHANNELS 3, k-induction    PASS
group_checker  p_started_never_stalled      a_no_conflict (scheduler)                   CHANNELS 3, k-induction    PASS
group_checker  p_active_ranges_held         (none)                                      CHANNELS 3, k-induction    PASS
group_checker  p_illegal_rejected           a_error_as_reference                        CHANNELS 1, k-induction    PASS
group_checker  p_range_rejected             a_error_as_reference                        CHANNELS 1, k-induction    PASS
group_checker  p_decode_matches_spec        a_start_ranges, a_wait_ranges               CHANNELS 1, k-induction    PASS
scheduler      p_ctx_offer_one_channel      a_offer_eligible                            CHANNELS 3, abc pdr        PASS
scheduler      p_one_slice_per_channel      a_one_context                               CHANNELS 3, abc pdr        PASS
scheduler      p_offer_not_in_seq           a_offer_eligible                            CHANNELS 3, abc pdr        PASS
scheduler      p_in_seq_matches             a_in_seq_by_handshake                       CHANNELS 3, abc pdr        PASS
scheduler      p_waiting_iff_queued         a_waiting_iff_queued                        CHANNELS 3, abc pdr        PASS
scheduler      p_slice_round_robin          (none)                                      CHANNELS 3, abc pdr        PASS
scheduler      p_start_round_robin          (none)                                      CHANNELS 3, abc pdr        PASS
scheduler      p_no_hang_start_pick         (none)                                      CHANNELS 3, abc pdr        PASS
scheduler      p_no_hang_slice_offer        (none)                                      CHANNELS 3, abc pdr        PASS
=============  ===========================  ==========================================  =========================  ======

``p_inv_*`` properties are the inductive strengthening that lets k-induction
close; they are proved like the others (not listed). Notes:

* TMR register: the proof script moves each copy flop's output onto a wrapper
  net and drives the copy with a multiplexer, so any one copy can be forced
  to any value in any cycle while the flop reloads as the design says.
* Scrub slot: the bound proved is the specification's 8 cycles; the same
  proof with the bound at 5 passes and at 4 fails, so the worst wait seen is
  4 cycles (fix write-backs of reads already in flight).
* Front end: the response bound is 22 cycles for a window access (range
  check, the bus grant bound of 16, the read latency); register accesses
  answer in the next cycle.
* Bus slot: ``p_bus_slot_within_bound`` is the specification's 16 cycles
  with every requester free but the write queue, which asks only for writes
  and, after WqDepth = 8 grants in one bus wait, for nothing. That premise is
  ``iv_port_arb_wq``'s: the arbiter and the real write queue with a credit
  model of the sequencer, lane datapath and gather/scatter unit; its
  strengthening (``p_inv_credits_account``, ``p_inv_wait_no_refill``,
  ``p_inv_ring_count``, ``p_inv_ring_pointers``, ``p_inv_head_before_ring``)
  has no twins. Its rule for the gather/scatter unit, no commit while a pool
  window request stands, is ``iv_gs_window_hold``'s, on the unit with every
  input free (all three proofs in ``tests/formal/port_arb/``).
* Scheduler STATE: an idle or waiting channel is WAITING exactly while the
  FIFO model's level is not zero, also while a refill hides its head.
* Round-robin bounds are exact: with CHANNELS - 2 the proofs fail.

Parameters
----------

Defaults (CHANNELS = 8, NREG = 512, FIFO_DEPTH = 4, SCRUB_INTERVAL = 64),
except:

* group checker and scheduler at CHANNELS = 3: the heads (128 free bits a
  channel) and the per-channel TMR state grow the proof with every channel,
  and three channels are the least with a candidate against two others;
  every channel is the same generate instance.
* the group checker's decode proof at CHANNELS = 1: the decode is one
  function per channel, selected by the pick's one-hot. The hazard proof
  states its properties on the checker's decoded ranges; the decode proof
  shows those ranges are the start-check table's (a reference decode written
  here, 40-bit arithmetic), so together they cover the requirement.
* command FIFO at FIFO_DEPTH = 2: the head register and one store slot
  behind it; the ring logic is the same at 4 and 8.
* TMR register at WIDTH = 8, RESET_VALUE = 0xA5 (the proof is bitwise).
* scheduler: the sequencer model reports within 4 cycles (the bounds scale
  with it).

Assumptions
-----------

=============================  ================================================  ===================================
assumption                     where                                             source
=============================  ================================================  ===================================
the proof starts in reset      every wrapper                                     reset synchroniser
zeroize done stays set         port arbiter, scrubber, scheduler                 iv_zeroize (ZERO_DONE until reset)
grant only for a request       scrubber, front end                               iv_port_arb (proved above)
pool read answers in t + 3     port arbiter (fix queue input), front end         unit interfaces, iv_pool
bus window grant within 16     front end                                         iv_port_arb
                                                                                 (p_bus_slot_within_bound)
write queue writes only;       port arbiter                                      iv_write_queue; iv_port_arb_wq
after 8 grants in one bus                                                        (p_bus_wait_wq_drained)
wait no request
STB only with CYC              front end                                         Wishbone B4
credit taken only when free;   write queue                                       iv_access_seq, iv_lane_dp,
push only for a taken credit                                                     iv_gs_unit
credit rules of the            write-queue premise (iv_port_arb_wq)              iv_access_seq, iv_lane_dp,
sequencer, lane datapath and                                                     iv_gs_unit (its commit hold:
gather/scatter unit                                                              p_no_take_while_window_req)
one pick a cycle, one-hot      group checker                                     iv_scheduler (rr_pick)
head frozen while active,      group checker                                     specification, start arbitration
reserved, picked or checked                                                      (the FIFO head stays until pop)
reservation on a WAIT verdict  group checker                                     iv_scheduler (resv_take)
abort sources differ           scheduler                                         unit interfaces, iv_scheduler
FIFO model: a level of depth   scheduler                                         iv_cmd_fifo, iv_cmd_store; front
3, refills of any length,                                                        end (push to a full FIFO refused)
push only when not full; a
flush keeps its push
sequencer: two contexts,       scheduler                                         unit interfaces, iv_access_seq
one report each, in order,
within 4 cycles (fairness)
no push while the store is     command FIFO                                      unit interfaces, iv_cmd_store
busy; store read granted                                                         (front end holds STALL)
within 3 cycles; ideal store
no upset in the head register  command FIFO pop order                            fault model: upsets are the fault
(dirty low)                                                                      tests'; see below
=============================  ================================================  ===================================

The pop-order proof assumes the head register clean rather than proving it:
that a stored codeword decodes with syndrome zero is the Hsiao code's own
identity, which the solvers do not close through the XOR trees in the time
allowed. Abstractions: the pool is its response timing with the check result free;
the command store writes a push at once and answers a read two cycles after
its grant with the stored word, no upsets (upsets in the FIFO are the fault
tests'); the checker's verdicts, the write queue's events and the front
end's controls are free inputs of the scheduler. What the proofs do not
show: no-hang is proved as bounded start picks and slice offers under the
sequencer's fairness, not end to end through the sequencer, datapath and
write queue (the top-level watchdog tests cover that); the scrubber's whole
sweep period is the top-level tests' (its due times and address walk are
proved).

sram_edac
---------

``tests/formal/sram_edac_seq/`` and ``tests/formal/sram_edac_mem_port/``
hold the companion block's proofs: the pin protocol and the operation
boundaries of the pin sequencer, and the request queue of the memory port.
Same runner, same rules, every proof starts in reset. Result of the last
run (the complete ``make formal`` above): all 31 properties PASS, 4 proofs;
the two memory port proofs are the longest (60 to 110 s each in an earlier
run beside other builds).

==================  =============================  ==================================  ======================  ======
unit                property                       concurrent twin                     parameters, engine      result
==================  =============================  ==================================  ======================  ======
sram_edac_seq       p_no_oe_we_overlap             a_no_oe_we_overlap                  defaults, abc pdr       PASS
sram_edac_seq       p_one_chip_select              a_one_chip_select                   defaults, abc pdr       PASS
sram_edac_seq       p_strobe_under_chip_select     a_strobe_under_chip_select          defaults, abc pdr       PASS
sram_edac_seq       p_no_drive_with_oe             a_no_drive_with_oe                  defaults, abc pdr       PASS
sram_edac_seq       p_drive_enables_together       a_drive_enables_together            defaults, abc pdr       PASS
sram_edac_seq       p_drive_only_in_write          a_drive_only_in_write               defaults, abc pdr       PASS
sram_edac_seq       p_drive_after_read_turnaround  a_drive_after_read_turnaround       defaults, abc pdr       PASS
sram_edac_seq       p_bank_turnaround              a_bank_turnaround                   defaults, abc pdr       PASS
sram_edac_seq       p_address_still_under_strobe   a_address_still_under_strobe        defaults, abc pdr       PASS
sram_edac_seq       p_write_data_under_strobe      a_write_data_stable                 defaults, abc pdr       PASS
sram_edac_seq       p_write_data_held              a_write_data_held_to_hold           defaults, abc pdr       PASS
sram_edac_seq       p_reset_strobes_inactive       a_reset_strobes_inactive            defaults, abc pdr       PASS
sram_edac_seq       p_reset_pins_cleared           a_reset_pins_cleared                defaults, abc pdr       PASS
sram_edac_seq       p_take_at_boundary             a_take_at_boundary                  defaults, abc pdr       PASS
sram_edac_seq       p_pop_only_valid_head          a_no_pop_without_head (mem port)    defaults, abc pdr       PASS
sram_edac_seq       p_grant_only_requested         a_grant_needs_request (scrubber)    defaults, abc pdr       PASS
sram_edac_seq       p_scrub_yields_to_head         a_scrub_yields_to_head              defaults, abc pdr       PASS
sram_edac_seq       p_head_wait_bounded            a_head_wait_bounded                 defaults, abc pdr       PASS
sram_edac_seq       p_result_in_pop_order          a_result_in_pop_order               defaults, abc pdr       PASS
sram_edac_seq       p_results_pending_bounded      a_results_pending_bounded           defaults, abc pdr       PASS
sram_edac_mem_port  p_ack_err_exclusive            a_ack_err_exclusive                 WBUF_DEPTH 1-4, pdr     PASS
sram_edac_mem_port  p_no_response_without_request  a_no_response_without_request       WBUF_DEPTH 1-4, pdr     PASS
sram_edac_mem_port  p_outstanding_bounded          a_outstanding_bounded               WBUF_DEPTH 1-4, pdr     PASS
sram_edac_mem_port  p_stall_while_full             a_stall_while_full                  WBUF_DEPTH 1-4, pdr     PASS
sram_edac_mem_port  p_response_in_order            a_response_in_order                 WBUF_DEPTH 1-4, pdr     PASS
sram_edac_mem_port  p_answer_when_due              a_answer_when_due                   WBUF_DEPTH 1-4, pdr     PASS
sram_edac_mem_port  p_levels_bounded               a_levels_bounded                    WBUF_DEPTH 1-4, pdr     PASS
sram_edac_mem_port  p_unanswered_level             a_unanswered_level                  WBUF_DEPTH 1-4, pdr     PASS
sram_edac_mem_port  p_pointers_follow_levels       a_pointers_follow_levels            WBUF_DEPTH 1-4, pdr     PASS
sram_edac_mem_port  p_head_in_order                a_head_in_order                     WBUF_DEPTH 1-4, pdr     PASS
sram_edac_mem_port  p_done_slot_live               a_done_slot_live                    WBUF_DEPTH 1-4, pdr     PASS
==================  =============================  ==================================  ======================  ======

Notes:

* TMR: each proof script connects copies b and c of the unit's
  ``iv_tmr_reg`` to copy a, so the state register is one register: the
  fault-free TMR register, whose vote equals a plain register (TMR register
  proof above). Upsets are the fault tests'. With the three copies kept, the
  pin proof had not finished after 15 minutes; with one it takes 40 s.
* Pins: address and chip selects change only with both strobes high, and a
  write's data only after its hold, except at the edge at which a strobe
  rises when its operation has HOLD = 0 (the next setup starts there). The
  strobes and drive enables go inactive in the cycle reset asserts; the
  address, chip selects and data are cleared at the next edge. So the
  address property holds through reset, and data hold is not claimed for a
  write cut by reset (specification, reset in operation).
* Turnaround: the first write after a read drives no sooner than the read's
  HOLD plus the write's TA_RW after ``oe_n`` rises, with TIMING free to
  change between operations; a chip select low on another bank than the
  last one low follows at least the running operation's TA_BANK cycles with
  every chip select high. Both hold across reset: the first cycle of a
  reset counts as the last strobe cycle of a read with no hold on an
  unknown bank, since at cycle granularity a reset may cut a read in any
  strobe cycle, its first included (the async reset raises ``oe_n`` before
  the next edge). The checker's twins track the same way, their trackers
  started by the reset-seen guard rather than cleared by reset. The proofs
  show the specification's minimum, reset cycles counted as idle; that the
  sequencer counts its turnarounds from the release of reset, so the reset
  cycles come on top, is measured by ``test_reset_cut_read_turnaround``,
  not proved.
* Boundaries: a waiting queue head is passed over at 5 boundaries at most
  (the write-back of the read before it, the request that write-back
  parked, a scrub read, that request's write-back parking the scrub read,
  the scrub read resumed) and taken at the next. The bound of 6 is exact:
  at 5 the proof fails, and without the scrub yield it fails (a scrub read
  at every boundary starves the head).
  At most 2 results are outstanding (a read's decode follows the next pop).
* Memory port: every WBUF_DEPTH, in two proofs of the same wrapper (1 to 3
  in one, 4 alone: all four in one proof take 5 minutes). The response from
  a result stored while an earlier response is due is reachable only from
  WBUF_DEPTH = 3: a fault planted in it is caught at 3 and 4, not at 2.
* Checked by planted faults in copies of the RTL: the address, chip-select
  and data flops back on the asynchronous reset, no address in the hold
  phase, TA_RW from the previous operation's TIMING, no scrub yield, a
  read's result on the wrong slot; each fails its proof.

=============================  ==================  ==========================================
assumption                     where               source
=============================  ==================  ==========================================
the proof starts in reset      every wrapper       reset synchronisers
SETUP and WRWIDTH not 0        sequencer           sram_edac_regs refuses them
                                                   (a_timing_supported)
queue head and scrub address   sequencer           sram_edac_mem_port (decode at acceptance),
mapped; no head needing no                         sram_edac_regs (scrub range)
pins
queue head held until popped   sequencer           sram_edac_mem_port (a request not taken
(boundaries proof)                                 at once is queued)
pops only a valid head; one    memory port         sram_edac_seq (p_pop_only_valid_head,
result per popped read or                          p_result_in_pop_order)
RMW, in pop order
=============================  ==================  ==========================================

Everything else is free: TIMING, CTRL and the diagnostics every cycle, the
pads' data and check bits (so every decode outcome), the scrub request and
address, the Wishbone requests and the protection ranges, and when the
sequencer model reports. What these proofs do not show: the specification's
cycle bounds (a request answered within ``(WBUF_DEPTH + 1) x (T_RMW +
T_SCRUB + 2 TA)`` cycles, a due scrub read started within W): the proofs
bound boundaries and outstanding results, not cycles, and simulation covers
the rest; the strobe lengths and the SETUP lead in cycles, which the SRAM
model checks in every test; the register file and the scrubber, which have
bound checkers only.

Mutation testing
================

``make mutants`` runs the mutation table ``tests/mutants/mutants.tsv``: 30
deliberate test bugs, one-line faults on lines drawn once by
``tests/mutants/draw.py`` (``shuf`` with the recorded seed 20261219 over the
engine's statement lines, 15 from lines that look like control logic and 15
from the rest; the draw's output is kept beside it). Each row names the file
and line (where the drawn line stands in the present RTL; the draw record
keeps where it stood when drawn), the old and new text, whether the line is
control logic (22 of the 30 are), the test that runs against it and the
result. The scheduler's WAITING rule and the gather/scatter unit's commit hold
moved nine rows (2, 5, 11, 15, 20, 23, 24, 26 and 30), their text unchanged.
``tests/mutants/run.py`` plants each fault in a copy of the tree under
``build/mutants/``, never in the product, and runs the row's test there. A
kill is a failed cocotb test: an assertion, a model mismatch or the
testbench's cycle watchdog (a failed assertion that stops the simulator before
cocotb's summary counts as an assertion kill); a build error, a crash or a
wall-clock time-out is no kill, and a line that no longer matches its old text
fails the run.

Last run over all 30 rows, a clean-clone ``.ci/run`` on the present RTL: 30
killed (8 by an assertion, 22 by a model mismatch or a watchdog), none
waived.

sram_edac has its own table, ``tests/mutants/sram_edac.tsv``: 30 rows drawn
once by the same script over sram_edac's own units (``draw.py 20261220
--list rtl/sram_edac.f --own 'rtl/sram_edac*.sv'``: the package and the
shared ``iv_tmr_reg`` and ``iv_reset_sync`` left out; 236 control and 277
other candidate lines, 15 of each drawn; 20 of the 30 lines judged control
logic). The record is ``tests/mutants/draw_sram_edac_20261220.txt``. The
engine's draw, run on the tree it was drawn from, still reproduces its
record. ``make mutants`` runs both tables (``run.py --table``) and fails if
either fails; at most two rows of each table are waived. Every sram_edac
row runs ``test_sram_edac[defaults]`` but row 1, which runs
``test_sram_edac_corners[depth4]``.

Last run of the sram_edac table over all 30 rows, on this RTL (``run.py
--update``, which wrote the table's result column): 29 killed (14 by an
assertion, 15 by a model mismatch or a watchdog) and 1 survivor, waived. Row
1 (``scrub_yield`` set instead of cleared when the sequencer goes idle) lets a
bus request that reaches the idle sequencer at the boundary where a scrub
read is due go first; the scrub read still starts within W, so no figure
catches it. The sequencer's bound checker asserts the specification's order
(``a_scrub_before_head``: a due scrub read goes before the queue head unless
the last operation taken was a scrub read), and the corner test
``test_scrub_due_at_idle_boundary`` makes that meeting, so row 1 is killed by
that assertion. The waiver:

* row 30 (reset value of the capture register): equivalent. The line runs
  only in reset, and the capture register is read only after a capture has
  loaded it (a bus read's decode, the merge cycle and DIAG_LAST_CB all follow
  a capture). eqy does not prove it: its partition proofs compare the flop's
  own reset value.

Not yet run
===========

``make synth`` (synthesis and floorplan, slack, flops per unit, TMR copies)
and ``make pnr`` (layout and gate-level checks) run outside CI; ``make pnr``
has run on sram_edac only, not on the engine.