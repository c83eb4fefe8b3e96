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

The specification is in `doc/` (reStructuredText): `doc/spec.rst` (behaviour,
address map, command format, micro-architecture, behaviour under upsets),
`doc/interfaces.rst` (unit ports), `doc/gather_scatter.rst` (the
gather/scatter unit's internals), `doc/verification.rst` (test plan and cover
points).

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
further sizes.

## Layout

| path | contents |
|---|---|
| `rtl/` | one module per file; `iron_vector.f` (synthesis) and `iron_vector_sim.f` (simulation) file lists; `lint_waivers.vlt` (empty: no waivers) |
| `rtl/sva/` | bound assertion checkers and their shared reset-seen guard (simulation list only) |
| `tests/unit/`, `tests/top/` | cocotb testbenches, run by pytest |
| `tests/model/` | Python reference model and Hsiao code |
| `tests/sram_models/` | the project's behavioural models of the SRAM macros |
| `tests/cases/`, `tests/fixtures/` | test inputs written here / taken from elsewhere |
| `flow/` | elaboration check, macro black boxes, OpenROAD flow settings (`config.mk`, `constraint.sdc`, `pdn.tcl`), the `make synth` timing script and report reader |
| `doc/` | specification |

## Running

Tools: Verilator 5.052, slang, Verible, Yosys 0.69 with `read_slang`,
Python 3.11 with the packages in `tests/requirements.txt`
(`python3 -m pip install -r tests/requirements.txt`); for `make synth`,
OpenROAD-flow-scripts with the ihp-sg13g2 platform (`FLOW_HOME`).

The test command, which CI runs through `.ci/run`:

    make lint test elab

- `make lint`: Verilator `-Wall` and slang (`-Werror`) on the whole design
  with its checkers and macro models, and Verible's format check on every
  SystemVerilog file. No lint waivers.
- `make test`: every unit, model, top-level and fault test (pytest running
  cocotb 2.1 on Verilator, in parallel), assertions on, random initial state,
  fixed seeds. About 8 minutes on eight cores.
- `make elab`: Yosys reads the whole design (`read_slang`, macros as black
  boxes) and fails on any latch, combinational loop, undriven or multiply
  driven net, or any Yosys warning it cannot classify.

Outside CI (about half an hour; not run by `.ci/run`):

    make synth FLOW_HOME=/path/to/OpenROAD-flow-scripts/flow

runs the stock flow through synthesis and floorplan in `SYNTH_DIR` (default
`/tmp/iron_vector_synth`, outside the repository), re-buffers fanout, and
prints the slow-corner worst and total negative setup slack, every endpoint
under 2.7 ns, the 20 worst register-to-register endpoints, the worst port
paths, cell and flop counts per unit, and whether every TMR register kept its
three copies. It fails on a flow error, a missing or unparsed report line,
lost TMR copies, a register-to-register slack under 2.7 ns or a negative
port path.

## Measured targets

Measured by `make test` (the `targets` and `gather_scatter` groups of
`tests/top/test_top.py`, with the scrubber running), which prints the figures
at the end of its run and fails when one is missed. Worst figures of the last
run; cycles from the CMD_HI acknowledge to the DONE interrupt.

| target | limit | measured |
|---|---|---|
| element-wise command, R = 256 destination registers (requirements) | 3R+24 = 792 | 789 |
| element-wise command, R = 64 (worst of add, axpy, partial tail) | 216 | 205 |
| dot product, R = 256 source registers (requirements) | 2R+24 = 536 | 532 |
| dot product, R = 64 | 152 | 141 |
| longest wait between a channel's slices, eight channels saturated (requirements) | 400 | 342 |
| the same with a mix of random-index int8 scatters, gathers and adds | 400 | 314 |
| scrub sweep of all 512 words (requirements) | 40,000 | 32,768 |
| gather and scatter, R = 64, identity, random and all-equal indices at both widths (specification, "Gather/scatter unit") | S + ceil(S/64) + 24 each | every case met, smallest margin 10 (scatter int8 all-equal: 212 of 222) |
| the same at the second parameter set, R = 256 (`second_params` group) | S + ceil(S/16) + 24 each | 11 of 12 cases met, smallest margin 4 (gather int8 random: 3,003 of 3,007); scatter int8 random misses: 5,123 of 5,120 (known issues) |

S is the pool slots the command needs for its actual indices (the model's
`gs_slot_count`). A bound checker asserts in every top-level test that a
command reaching its FIFO head alone, with nothing running, gets its start
decision within 3 cycles (the scheduler's target).

Measured by `make synth` (not part of CI; one run on the RTL of this
revision, slow corner, ideal wires, fanout re-buffered by `repair_design`,
no timing repair):

| figure | target | measured |
|---|---|---|
| worst register-to-register setup slack at 13.333 ns | >= 2.7 ns | 2.453 ns (missed: 19 endpoints, known issues) |
| worst path from or to a port with the SDC's port delays | >= 0 | +2.477 ns |
| total negative slack | 0 | 0 |
| cells / flops | | 170,203 / 28,554 (largest: gather/scatter unit 8,044, scheduler 6,273 flops) |
| TMR registers with all three copies kept | all | 198 of 198 |

## Known issues

- Gather/scatter cycle bound missed in one case at the second parameter set:
  int8 scatter with random indices at R = 256 takes 5,123 cycles against
  S + ceil(S/16) + 24 = 5,120 (`make test`, `second_params` group). The
  bound's scrub term counts one slot per 16 of the command's slots, while the
  scrubber takes one per 16 cycles of its whole length: about 20 more slots
  here, against 24 cycles of allowance of which the command's start and end
  use 7. No port cycle idles inside the command. The test
  `test_params_gs_latency_known_miss` measures the case on its own and passes
  while it misses (it fails the day the bound is met); every other case gates
  CI in `test_params_gs_latency_targets`. At the defaults
  (SCRUB_INTERVAL = 64) every case meets the bound.
- Setup slack target missed in synthesis: worst register-to-register slack
  2.453 ns against the 2.7 ns target (`make synth`), 19 endpoints, all on one
  path family: a command FIFO's head register through the Hsiao corrector
  and the opcode decode into the group checker's start-check decode register
  (`u_checker.u_cand_dec_tmr`), and into the FIFO head registers. Two
  high-fanout nets on it (21 and 29 loads, about 2.9 ns together) are left
  unbuffered because `make synth` runs no timing repair; `make synth`
  therefore exits non-zero. Earlier runs of
  this path: 1.66 ns and 2.02 ns before the FIFO head register and the
  per-channel decode.
- Place and route and the gate-level reset check from unknown state have not
  been run; 75 MHz after layout is not shown. The standard cells take about
  2.79 mm2, 77 % of the floorplan's fixed 2 mm x 2 mm die with the macros: a
  layout run needs a larger die or a smaller gather/scatter unit (8,044
  flops).
- Coverage, formal proofs and mutation testing (the requirements' second CI
  tier) are not built yet.
- The element-wise latency has 3 cycles of margin at R = 256 (789 of 792);
  fix write-backs caused by upsets during a command take port slots too and
  can use that margin up.
- Two copies of one TMR register upset in the same cycle are outside the
  fault model: the vote takes the wrong value. Five two-copy fault tests (a
  window limit, a FIFO level, the round-robin pointers, a slice counter, the
  credit count) show that the engine neither deadlocks nor writes outside
  the running command's destination, and list the checker assertions that
  such an upset breaks (they compare with a reference that the upset does
  not move).
- A corrected command FIFO entry is written back into the FIFO's head
  register; its copy in the slot array keeps the upset until a push reuses
  the slot (it is never read again).
- The Wishbone master of cocotbext-wishbone keeps one request in flight, so
  the top-level tests drive back-to-back pipelined traffic with their own
  small master and use cocotbext-wishbone's for one test only.
