# iron-vector

A time-shared integer vector engine for a spacecraft payload processor, in
SystemVerilog for IHP SG13G2 at 75 MHz. Eight command channels push 128-bit
commands through a Wishbone B4 pipelined slave; all channels share one
SECDED-protected register pool (NREG x 64 bits in the PDK's single-port SRAM
macros) and one SIMD lane datapath (four int16 or eight int8 lanes). A
scheduler with triplicated state interleaves the channels in round-robin
slices. Commands operate on register groups (head plus element count, no
strip-mining): add, sub, multiply low, axpy, dot product (48-bit
accumulator), gather and scatter on int8 and int16. A gather/scatter unit
beside the access sequencer generates the index, source and destination
accesses through the same pool port; out-of-range indices set sticky flags
and raise the FLAG interrupt.

Queued commands sit in a command store, one shared single-port SRAM macro
behind each channel's head register. Sequencing state is triplicated; data
held for a while carries a code instead: Hsiao SECDED on the command store,
the head registers and the dot accumulators, parity on the gather/scatter
queues.

The repository also holds a companion block for the same payload,
**sram_edac**, an EDAC controller for the payload's external asynchronous
SRAM (section "sram_edac" below). It is usable alone: its own top level, file
lists, specification page, checkers, tests and flow settings.

The specification is in `doc/` (reStructuredText): `doc/spec.rst` (behaviour,
address map, command format, micro-architecture, behaviour under upsets),
`doc/interfaces.rst` (unit ports), `doc/gather_scatter.rst` (the
gather/scatter unit's internals), `doc/verification.rst` (test plan, cover
points, coverage method, formal properties, mutation table),
`doc/sram_edac.rst` (the EDAC controller).

## Parameters

| parameter | default | supported |
|---|---|---|
| CHANNELS | 8 | 1 to 8 |
| NREG | 512 | 256, 512, 1024 |
| VLEN | 64 | 64 |
| SLICE | 16 | 1 to 64 |
| FIFO_DEPTH | 4 | 2, 4, 8 |
| SCRUB_INTERVAL | 64 | 16 to 65535 |

An unsupported value stops elaboration with an error. `make test` runs the
defaults and a second set (CHANNELS = 3, NREG = 1024, SLICE = 5,
FIFO_DEPTH = 2, SCRUB_INTERVAL = 16) at the top level; unit tests run
further sizes. The command store uses RM_IHPSG13_1P_64x64 up to 64 rows
(CHANNELS x FIFO_DEPTH x 2; the defaults are 64) and RM_IHPSG13_1P_256x64
above.

## Layout

| path | contents |
|---|---|
| `rtl/` | one module per file; `iron_vector.f` / `iron_vector_sim.f` and `sram_edac.f` / `sram_edac_sim.f` (synthesis and simulation file lists); `lint_waivers.vlt` (empty: no waivers) |
| `rtl/sva/` | bound assertion checkers, the test plan's cover points and the shared reset-seen guard (simulation lists only) |
| `tests/unit/`, `tests/top/` | cocotb testbenches of the engine, run by pytest |
| `tests/sram_edac/` | the EDAC controller's bench, asynchronous SRAM model, reference model and tests |
| `tests/model/` | the engine's Python reference model and Hsiao code |
| `tests/sram_models/` | the project's behavioural models of the SRAM macros |
| `tests/coverage/` | the coverage merge and report script |
| `tests/formal/` | formal wrappers (one folder per unit, both blocks), SymbiYosys scripts and their driver |
| `tests/mutants/` | the two mutation tables (deliberate test bugs: `mutants.tsv` for the engine, `sram_edac.tsv`), the script that drew their lines with its records, and the one that runs them |
| `flow/` | elaboration check, macro black boxes, OpenROAD flow settings (`config.mk`, `constraint.sdc`, `pdn.tcl`; `sram_edac/`), the `make synth` timing script and report reader, the `make pnr` report script and gate-level checks (`gatesim/`) |
| `doc/` | specification |

## Running

Tools: Verilator 5.052 (with `verilator_coverage`), slang, Verible, Yosys
0.69 with `read_slang`, SymbiYosys with its solvers, Python 3.11 with the
packages in `tests/requirements.txt` (`python3 -m pip install -r
tests/requirements.txt`); for `make synth` and `make pnr`,
OpenROAD-flow-scripts with the ihp-sg13g2 platform (`FLOW_HOME`) and the PDK
(`PDK_ROOT`); for the gate-level checks, Icarus Verilog.

The test command, which CI runs through `.ci/run`:

    make lint test elab coverage formal mutants

- `make lint`: Verilator `-Wall` and slang (`-Werror`) on both blocks with
  their checkers and macro models, and Verible's format check on every
  SystemVerilog file. No lint waivers.
- `make test`: every unit, model, top-level, fault and sram_edac test
  (pytest running cocotb 2.1 on Verilator, in parallel), assertions on,
  random initial state, fixed seeds.
- `make elab`: Yosys reads each block (`read_slang`, macros as black boxes)
  and fails on any latch, combinational loop, undriven or multiply driven
  net, or any Yosys warning it cannot classify.
- `make coverage`: the `make test` suite again with Verilator line, branch
  and user coverage, merged by `verilator_coverage`; fails under 90% line or
  branch coverage of the engine's or of sram_edac's synthesizable RTL (a gate
  each), on an unhit cover point of the test plan, a missing data file or a
  failed test.
- `make formal`: SymbiYosys proofs (k-induction or PDR) of the key control
  properties, one line per property: PASS, FAIL or UNKNOWN; anything but
  all-PASS fails.
- `make mutants`: the 30 deliberate one-line faults of
  `tests/mutants/mutants.tsv` and the 30 of `tests/mutants/sram_edac.tsv`,
  each planted in a copy of the tree and run against its test; fails on a
  survivor that is not waived, more than two waivers in a table, a build
  error, a time-out or a line that no longer matches its table.

Outside CI:

    make synth FLOW_HOME=/path/to/OpenROAD-flow-scripts/flow
    make synth-edac FLOW_HOME=...
    make pnr BLOCK=sram_edac FLOW_HOME=... PDK_ROOT=...

`make synth` runs the stock flow through synthesis and floorplan in
`SYNTH_DIR` (default `/tmp/iron_vector_synth`, outside the repository),
re-buffers fanout, runs the stock timing repair, and prints what the repair
changed, the slow-corner worst and total negative setup slack, every endpoint
under 2.7 ns, the 20 worst register-to-register endpoints, the worst port
paths, cell and flop counts per unit, and whether every TMR register kept its
three copies. It fails on a flow error, a missing or unparsed report line,
lost TMR copies, a register-to-register slack under 2.7 ns, a negative port
path, more than 90,000 cells or more than 17,000 flops. `make synth-edac`
does the same for sram_edac. `make pnr` takes a block through the stock
flow to final routing, prints the sign-off summary (`flow/pnr_report.py`) and
runs the gate-level checks (`make gatesim`); it has not been run on the
engine yet (known issues).

## Measured targets

Measured by `make test` (the `targets`, `gather_scatter`, `second_params` and
`window_bound` groups of `tests/top/test_top.py`, with the scrubber running),
which prints the figures at the end of its run and fails when one is missed.
Worst figures of the last run (a clean-clone `.ci/run` on this revision's
RTL); cycles from the CMD_HI acknowledge to the DONE interrupt.

| target | limit | measured |
|---|---|---|
| element-wise command, R = 256 destination registers (requirements) | 3R+24 = 792 | 789 |
| element-wise command, R = 64 (worst of add, axpy, partial tail) | 216 | 205 |
| dot product, R = 256 source registers (requirements) | 2R+24 = 536 | 532 |
| dot product, R = 64 | 152 | 141 |
| longest wait between a channel's slices, eight channels saturated (requirements) | 400 | 342 |
| the same with a mix of random-index int8 scatters, gathers and adds | 400 | 314 |
| scrub sweep of all 512 words (requirements) | 40,000 | 32,768 |
| gather and scatter, R = 64, identity, random and all-equal indices at both widths (specification, "Gather/scatter unit") | S + ceil((S + 24) / 63) + 24 each | every case met, smallest margin 10 (scatter int8 all-equal: 212 of 222) |
| the same at the second parameter set, R = 256 | S + ceil((S + 24) / 15) + 24 each | every case met, smallest margin 11; scatter int8 random 5,125 of 5,142 |
| element-wise command at the second parameter set, R = 512 in place, every operation and width (specification, "Targets") | max(3R + 24, S + ceil((S + 24) / 15) + 24) = 1,664 | 1,648 |
| the same, R = 256 / partial tail R = 341 / R = 512 with both sources one group (S = 2R) | 845 / 1,117 / 1,560 | 828 / 1,101 / 1,100 |
| dot product at the second parameter set, R = 512 / R = 256, both widths | 1,118 / 572 | 1,104 / 557 |
| pool window read, acceptance to ACK, beside gathers and scatters, both parameter sets (specification, "Pool port") | 1 + 16 + 3 = 20 | 11 |

S is the pool slots the command needs for its actual indices (the model's
`gs_slot_count`). A bound checker asserts in every top-level test that a
command reaching its FIFO head alone, with nothing running, gets its start
decision within 3 cycles (plus one per cycle cancelled by an upset head).

Measured by `make synth` (not part of CI; one run on the RTL of this
revision, slow corner, ideal wires, fanout re-buffered by `repair_design`,
then the stock `repair_timing`):

| figure | target | measured |
|---|---|---|
| worst register-to-register setup slack at 13.333 ns (0.3 ns clock uncertainty) | >= 2.7 ns | 3.226 ns |
| worst path from or to a port with the SDC's port delays | >= 0 | +2.115 ns (bus inputs into the front end's command staging) |
| total negative slack | 0 | 0 |
| what the stock timing repair changed | | nothing: no violating path (0 buffers, 0 resizes) |
| flops | <= 17,000 | 16,428 (gather/scatter unit 4,376, scheduler 2,313, front end 1,816, group checker 1,603, write queue 1,425, lane datapath 1,248, command FIFOs 8 x 181 and command store 800) |
| cells after the fanout and timing repair | <= 90,000 | 119,874 (missed: known issues) |
| TMR registers with all three copies kept | all | 148 of 148 |

The die stays 2 mm x 2 mm: 1.84 mm2 of standard cells and the three macros
with their halos fill 54% of its core (`flow/config.mk`).

Measured by the second CI tier:

| figure | target | measured |
|---|---|---|
| `make formal`: properties proved by k-induction or PDR | all | 136 of 136 lines PASS in 265 s on 8 cores beside a layout run: the engine's 94 (64 of the test plan, 30 helper invariants) and sram_edac's 31 properties (42 lines: the memory port's 11 run at two queue depths) |
| `make mutants`: deliberate one-line faults killed | 30 per table, at most 2 waived | engine 30 of 30 killed (`tests/mutants/mutants.tsv`); sram_edac 29 of 30 killed, 1 waived as equivalent (`tests/mutants/sram_edac.tsv`) |
| `make coverage`: line / branch coverage of the synthesizable RTL, cover points | 90% / 90% per block, all hit | engine 401 / 404 lines (99.3%), 481 / 490 branches (98.2%); sram_edac 133 / 133 lines, 186 / 186 branches (100%); every cover point of the test plan hit |

## sram_edac

`sram_edac` (`rtl/sram_edac*.sv`, specification `doc/sram_edac.rst`) is an
EDAC controller for the payload's external asynchronous SRAM, on the same
clock: a Wishbone B4 pipelined memory port (32-bit data, byte SEL) over
BANKS x 2^ADDR_W words, a Wishbone register port, flopped SRAM pins (address,
a chip select per bank, `oe_n`, `we_n`, 32 data and 7 check bits with
separate out, in and output-enable ports), a (39,32) Hsiao code with
write-back of corrected words, a posted write buffer, atomic read-modify-write
for partial writes, a background scrubber, an error log, diagnostics (one-shot
XOR mask, check-bit override, raw check-bit readback), two write-protected
ranges, programmable pin timing and TMR of its configuration and state
machines. It shares the TMR register and the reset synchronizer with the
engine through its own file lists.

| parameter | default | supported |
|---|---|---|
| ADDR_W | 19 | 10 to 24 |
| BANKS | 2 | 1 to 4 |
| WBUF_DEPTH | 2 | 1 to 4 |

Tests (`tests/sram_edac/`, part of `make test`): an asynchronous SRAM model
that checks the pin protocol every cycle, and in every instant that no
address, chip-select or data pin changes as a strobe rises (at reset as in
operation), with a bit-flip backdoor; a Python reference model written from
the specification; 19 cocotb tests (register map, random traffic with
configuration changes, single-bit upsets, double-bit upsets under each
policy, counter saturation, scrub under load, scrub policies, write
protection, diagnostics, bank switching, timing sweep, reset in operation
with posted writes in flight and resets inside write and read strobes,
the turnarounds after a read cut by a one- or two-cycle reset (a write, and
an access on another bank, taken as soon as the block leaves reset),
random initial state, TMR upsets, write-back hazards, interrupt timing, the
shortest scrub interval at the reset timing, a sweep of short scrub
intervals under load) at three parameter sets: the defaults, (ADDR_W, BANKS,
WBUF_DEPTH) = (10, 4, 4) and (10, 1, 1); and two corner tests at
WBUF_DEPTH = 4 (a read result waiting in its slot, a bus read meeting a due
scrub read at an idle boundary).

Measured by `make test` (the `sram_edac` lines of its printout), at the
minimum timing (SETUP = 1, no wait states, no hold) and over ten swept
settings:

| figure | target | measured |
|---|---|---|
| read, acceptance to ACK | 5 + wait states | 4 at the minimum; 3 + SETUP + RDWAIT in every swept setting |
| back-to-back reads in one bank | one word per 2 + wait states | 2 at the minimum, T_RD in every swept setting (WBUF_DEPTH >= 2; WBUF_DEPTH = 1 misses, known issues) |
| posted write, acceptance to ACK | 1 | 1 |
| partial write, acceptance to ACK | 2 x read time + 2 | 6 of 10 at the minimum; within the target in every swept setting with 2 HOLD + WRWIDTH + TA_RW <= 5 + RDWAIT (specification) |
| scrub of 64 words every 32 cycles under full bus load | 2,035 (specification's bound) | 2,021 to 2,026 |
| a due scrub read's start after falling due (specification's W) | W (14 at the minimum timing, 156 at the reset timing) | reached, never exceeded, at HOLD 0 and HOLD > 0 |
| a bus request's answer at any SCRUB_INTERVAL (specification's bound) | (WBUF_DEPTH + 1) x (T_RMW + T_SCRUB + 2 TA) | SCRUB_INTERVAL 16 at the reset timing: 51 cycles (bound 444); short-interval sweep under load: 612 to 633 of 740 (WBUF_DEPTH 4), 325 to 338 of 444 (defaults) |

Measured by `make synth-edac` (slow corner, ideal wires; one run on the RTL
of this revision): 9,928 cells, 1,665 flops (all four TMR registers kept
their three copies), worst register-to-register slack 6.799 ns, worst port
path +3.736 ns (memory-port inputs into the SRAM data-out flops).

Measured by `make pnr BLOCK=sram_edac` (stock flow to final routing, with
the SDC's minimum port delays, on the RTL and flow settings of this revision;
five cores beside a CI run, 79 minutes, of which detailed routing 69):
10,388 nets routed, none unrouted, no router DRC violation, no instance off
the power grid; setup WNS +1.130 ns (slow corner) and +5.834 ns (fast); hold
WNS +0.364 ns (slow) and +0.013 ns (fast: the bus outputs against their
-0.35 ns minimum delay); reset recovery and removal +8.48 / +0.46 ns slow,
+11.25 / +0.13 ns fast; 10,334 cells, 173,867 um2, 59.0% utilisation; the
sign-off report passes. Both gate-level checks on the routed netlist (reset
from unknown state in Icarus, then 2,000 idle cycles with 33 non-data
outputs known; the top-level netlist test against the model) pass, run by
`make pnr` itself. The flow also counts 99 nets over the library's fanout
limit (no slew or capacitance violation), which the sign-off criteria do not
include. KLayout DRC and LVS were not run.

## Known issues

One list, a line and a reason each.

- **Cell count over its target** (`make synth`): 119,874 cells after the
  fanout and timing repair against 90,000 (flops 16,428, under their 17,000
  target). Moving the FIFO entries into the command store and the data
  words out of TMR cut 12,100 flops, but the logic stayed: about 16,000
  XOR/XNOR cells of Hsiao encoders and correctors (16 head correctors for
  the corrected heads, the store, the pool, the accumulators), the group
  checker's eight parallel head decodes with their tail adders, and the TMR
  voters. Two attempts were made: the storage rework above (best figure,
  119,874), and mapping with abc's area script (`ABC_AREA`), which gave more
  cells (136,493 before the repair) and was not kept. Sharing the head
  correctors between the consumers of the command fields is the next step.
- **Place and route of the engine not run**: `make pnr` and the gate-level
  checks exist and run on sram_edac (above), but a layout of the engine at this
  cell count cannot finish inside a working session (sram_edac's 10,000
  cells take half an hour to an hour and a half, by load, and the engine
  has twelve times the cells); 75 MHz after layout is not
  shown for the engine and its gate-level checks have not run on a netlist.
  Its SDC now carries minimum port delays too, so hold at its ports is
  checked by the layout's sign-off when it runs, not before.
- **Icarus and the SRAM model**: Icarus 13 evaluates `$countones` of an
  inverted vector wrongly, so under Icarus the asynchronous SRAM model's
  "one chip select at a time" check fires falsely; the gate-level test makes
  that check itself on the pins (the Verilator tests use the model's own).
- **CI time over its aim**: `.ci/run` on a clean clone, eight cores, beside
  a layout run on five of them: lint, `make test` and elab 26 minutes,
  `make coverage` 14.3, `make formal` 4.4, `make mutants` (60 faults, four
  at a time) 9.5: about 54 minutes against the half-hour aim (limit 180
  minutes). A machine with fewer cores takes longer in proportion; that was
  not measured.
- **sram_edac back-to-back reads at WBUF_DEPTH = 1**: with a one-entry
  request queue the next read is accepted only when the previous one is
  answered, so reads in one bank run one per max(T_RD, 3 + SETUP + RDWAIT)
  cycles instead of T_RD: the figure is missed wherever HOLD < 2 (4 instead
  of 2 at the minimum timing). The timing sweep of `test_sram_edac[narrow]`
  asserts that exact figure in every setting, so it fails the day the
  target is met. The defaults (WBUF_DEPTH = 2) meet it.
- **sram_edac partial write at slow write strobes**: the partial-write figure
  (2 x read time + 2) holds only where 2 HOLD + WRWIDTH + TA_RW <= 5 +
  RDWAIT (specification); at the reset timing a partial write takes 68
  cycles against 52. Measured, not gated, by `make test`.
- **sram_edac proofs not complete**: `make formal` proves the pin
  protocol, the reset order of the pins, the take order and the scrub yield
  of the pin sequencer and the in-order responses of the memory port, with
  two of the three TMR copies tied to the first (the fault-free register;
  with all three the pin proof did not finish in 15 minutes). Not proved:
  the specification's cycle bounds (response bound and scrub start bound W;
  the proofs bound boundaries and outstanding results, the tests measure
  the cycles), the cycle counts of strobes and SETUP (checked by the SRAM
  model in simulation), the register unit and the scrubber (bound
  checkers only), and TMR upsets.
- **sram_edac scrub rate at short intervals**: a scrub read that falls due
  while the previous one still waits is merged into it and not made up, so
  at a SCRUB_INTERVAL shorter than a scrub read's wait the range is swept
  more slowly than one word per interval (specification, "Scrubber").
- **sram_edac pin flops unprotected**: the pin and response flops are plain
  flops reloaded every cycle from voted state, so an upset lasts one cycle,
  but a flipped `we_n` or chip-select flop can strobe the SRAM for that
  cycle (voting behind the flops would break "every output from a flop").
- **Formal twins missing**: the scheduler's start-pick and offer bounds of
  the no-hang argument, the command FIFO's pointer and refill-bound
  properties, the write queue's tracked-entry-stays-queued and the group
  checker's active-ranges-held are proved by `make formal` but have no
  concurrent twin in their bound checkers. Retirement end to end (every
  accepted command retires, is rejected or aborted) is proved only for the
  scheduler's part with a bounded report assumption; the top-level watchdog
  tests cover the rest. The command FIFO's pop-order proof assumes no head
  upset.
- **Pool-window write in an upset cycle**: in the cycle an active command's
  FIFO head register is found dirty, the pool-window query counts that
  command as a hit, so a window write in that cycle gets ERR_O although it
  is outside every running range (software retries).
- **Double upset in a running command's head register**: an uncorrectable
  error that arises in the head register of a command already running is
  outside the fault model: checks against it are cancelled until it
  retires, but the datapath reads its fields from the corrector, which
  cannot repair them, so that command's results may be wrong.
- **Unprotected data flops**: the gather/scatter unit's merge buffer, held
  gather word and gather assembly word, and the lane datapath's EX2/ENC
  stage flops (including the accumulator store enable) are plain flops
  without a code; an upset there can corrupt one result undetected.
- **Area aims of single units** (not targets): the gather/scatter unit has
  4,376 flops against an expectation of about 3,500 (forwarding words and
  TMR queue heads, doc/gather_scatter.rst); the scheduler 2,313 and the
  group checker 1,603 against their aims of about 2,000 and 1,500.
- **Two copies of one TMR register upset in the same cycle** are outside the
  fault model: the vote takes the wrong value. Five two-copy fault tests show
  that the engine neither deadlocks nor writes outside the running command's
  destination, and list the checker assertions such an upset breaks.
- **Latency margin**: the element-wise latency has 3 cycles of margin at
  R = 256 (789 of 792); fix write-backs caused by upsets during a command
  take port slots too and can use that margin up. At the second parameter
  set the margins to the parameter-scaled bound are 14 to 18 cycles.
- **Gather/scatter bound argument loose by one slot**: the specification's
  argument ("Cycle bound": k <= ceil(T / SCRUB_INTERVAL) with T = S + k + 24)
  allows one scrub slot more than the term ceil((S + 24) / (SCRUB_INTERVAL -
  1)) when the port really idles all 24 cycles. Every measured case meets
  the stated bound with a margin of 10 or more, but the argument does not
  prove it.
- **Window stream slows gathers and scatters**: the gather/scatter unit
  commits nothing while a pool window request stands (so the window bound
  holds); a window read issued in every cycle after the previous response
  stretches the issue's R = 16 scatter from 213 to 279 cycles. The
  gather/scatter cycle bound is stated for a command alone on the engine.
- **Wishbone master**: the master of cocotbext-wishbone keeps one request in
  flight, so the top-level tests drive back-to-back pipelined traffic with
  their own small master and use cocotbext-wishbone's for one test only.
