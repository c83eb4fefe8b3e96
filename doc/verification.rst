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
fault               TMR and command FIFO upsets at the top level               ``tests/top/test_faults.py``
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
                    init before zeroize ends, scrub and bus bounds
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
                    sticky flags and the FLAG event only for a newly set flag
access sequencer    read streams of every operation kind, slices, preload switch,
                    credits, abort; hand-over of gather/scatter slices
gather/scatter      against the model and NumPy at three configurations: every
unit                directed index shape (identity, random, all-equal, alternating
                    words, index s and s - 1, all out of range, s = 0, count 1,
                    partial tails, duplicates), slot count S and the idle bound
                    with the port free, grant stalls, double-bit upsets and their
                    cut, slices resumed exactly, scheduler aborts, random mixes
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
  acknowledge to DONE IRQ; the gather/scatter bound S + ceil(S /
  SCRUB_INTERVAL) + 24 for identity, random and all-equal indices at both
  widths; 400 cycles between slices with eight channels saturated, also with
  a mix of random-index int8 scatters, gathers and adds; scrub sweep below
  40,000 cycles.
* Second parameter set (CHANNELS = 3, NREG = 1024, SLICE = 5, FIFO_DEPTH =
  2, SCRUB_INTERVAL = 16, ``params_tb``): the kernels at both widths, a short
  random stream against the parameterised model, and the gather/scatter
  bound at R = 256.

Fault tests
===========

``tests/top/test_faults.py``, with the assertions on:

* TMR campaign: during random streams on all channels (gather and scatter
  among them), one copy of a random bit of a random TMR register of every
  unit flipped mid-cycle every 3 to 20 cycles (a dense run every 3 to 6);
  each flip voted away and repaired at the next edge; every register and
  status word against the model, no command hung (cycle watchdog),
  TMR_MISMATCH equal to the number of flips, the fault interrupt raised.
* Command FIFO payload: single-bit flips in queued entries behind the head
  corrected at the head, executed and counted in FIFO_CORR; double-bit flips
  give CMD_ECC, nothing written, the channel halted.
* Two copies of one TMR register flipped in one cycle (a window limit, a
  FIFO level, the round-robin pointers, a sequencer slice counter and the
  credit count): the vote takes the wrong value, as the specification says;
  each test asserts what follows (no deadlock, no write outside the running
  command's destination) and lists the assertions that the wrong vote is
  expected to break, with the reason; any other assertion fails the test.

Cover points
============

Assertions at the top (``iron_vector_checker``) hold in every top-level test:
one grant a cycle, the scrub and bus bounds, zeroize first, every command read
inside its channel's ranges, every result write inside its own vd and outside
every other active command's ranges, and the start decision within 3 cycles.
Every bound checker arms its assertions through the shared reset-seen guard
``iv_sva_arm``: only once a clock edge has seen the reset, so random state
before the first reset fires none, whatever order a testbench uses.

Named cover properties in the bound checkers; the coverage target (a later
``make coverage``) will read them from Verilator's coverage data.

========================  =====================================================
cover point               meaning
========================  =====================================================
c_scrub_waits             a due scrub read waits for the port
c_bus_waits               a pool window access waits for the port
c_fix_stale_drop          a fix entry dropped by a newer write
c_fix_full_drop           a correctable read dropped by a full fix queue
c_scrub_wrap              the scrub address wraps
c_chk_wait                the group checker answers WAIT (hazard)
c_chk_reject_<code>       a rejection with each error code
c_sched_abort             a command aborted by an uncorrectable operand
c_sched_resume            a halted channel resumed
c_sched_flush             a halted channel flushed
c_seq_switch              a slice switch to a preloaded context
c_seq_continue            a slice continued with no preload
c_dp_scalar               a scalar-form step
c_dp_same_source          a step with vs1 equal to vs2
c_dp_tail_merge           a partial last register merged
c_dp_poison               a poisoned step
c_wb_err_<case>           each Wishbone ERR case
c_gs_merge_read           a scatter run that reads its old word
c_gs_slice_end            a gather/scatter slice ends before the command does
c_gs_abort                a gather or scatter aborted by an uncorrectable word
c_corrected_at_pop        a corrected FIFO head reported at its pop
c_sched_flag_event        a sticky flag newly set (FLAG event)
========================  =====================================================

Not yet run
===========

Coverage measurement, formal proofs (SymbiYosys), mutation testing and the
physical flow with gate-level simulation are later targets; none of them is
part of ``make test`` yet. ``make synth`` (synthesis and floorplan, slack,
flops per unit, TMR copies) runs outside CI.
