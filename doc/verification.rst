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
                    write-back of a corrected head
group checker       every rule against the model, random and edge ranges, windows,
                    locks, the pool window query
scheduler           start and slice round-robin fairness, halting, RESUME, FLUSH,
                    abort, retirement events, in-order commands; reservations: a
                    waiting command is not overtaken, waiters start by age
access sequencer    read streams of every operation kind, slices, preload switch,
                    credits, abort
lane datapath       every operation on both widths against the model with extreme
                    operands, scalar forms, dot at full pool length against NumPy,
                    tail merge at every partial length, poison
write queue         order, entries without writes, credits, retire events
==================  ======================================================================

Top-level tests
===============

* Kernels: the 512-element dotproduct and axpy kernels of *Zoozve*
  (section "Experiment and Evaluation") on all eight channels at once, int8
  and int16; shared read-only sources, one destination per channel guarded by
  its write window; every pool word and status word against the model, dot
  and axpy also against NumPy.
* Random command streams on fixed seeds on all channels, scrubber running,
  random pool window traffic between commands, random single-bit upsets in
  the macro models.
* Bad input: every rejection code, every Wishbone ERR case, halting, RESUME,
  FLUSH; gather and scatter rejected as ILLEGAL while their unit is not built.
* Corner cases: preemption while another channel reads the destination (the
  reader waits on the hazard); a waiting reader not overtaken by the writer
  channel's later commands; a double-bit upset in a dot operand; reset with
  eight commands in flight; bus requests during and right after reset.
* Targets, measured and asserted: element-wise 3R+24 and dot 2R+24 from push
  acknowledge to DONE IRQ; 400 cycles between slices with eight channels
  saturated; scrub sweep below 40,000 cycles.

Cover points
============

Assertions at the top (``iron_vector_checker``) hold in every top-level test:
one grant a cycle, the scrub and bus bounds, zeroize first, every command read
inside its channel's ranges, every result write inside its own vd and outside
every other active command's ranges, and the start decision within 3 cycles.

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
========================  =====================================================

Not yet run
===========

Coverage measurement, formal proofs (SymbiYosys), mutation testing and the
physical flow with gate-level simulation are later targets; none of them is
part of ``make test`` yet.
