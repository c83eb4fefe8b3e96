# iron-vector

A time-shared integer vector engine for a spacecraft payload processor, in
SystemVerilog for IHP SG13G2 at 75 MHz. Eight command channels push 128-bit
commands through a Wishbone B4 pipelined slave; all channels share one
SECDED-protected register pool (NREG x 64 bits in the PDK's single-port SRAM
macros) and one SIMD lane datapath (four int16 or eight int8 lanes). A
scheduler with triplicated state interleaves the channels in round-robin
slices. Commands operate on register groups (head plus element count, no
strip-mining): add, sub, multiply low, axpy and dot product (48-bit
accumulator) on int8 and int16.

The specification is in `doc/` (reStructuredText): `doc/spec.rst` (behaviour,
address map, command format, micro-architecture), `doc/interfaces.rst` (unit
ports), `doc/verification.rst` (test plan and cover points).

## Parameters

| parameter | default | supported |
|---|---|---|
| CHANNELS | 8 | 1 to 8 |
| NREG | 512 | 256, 512, 1024 |
| VLEN | 64 | 64 |
| SLICE | 16 | 1 to 64 |
| FIFO_DEPTH | 4 | 2, 4, 8 |
| SCRUB_INTERVAL | 64 | 16 to 65535 |

An unsupported value stops elaboration with an error.

## Layout

| path | contents |
|---|---|
| `rtl/` | one module per file; `iron_vector.f` (synthesis) and `iron_vector_sim.f` (simulation) file lists; `lint_waivers.vlt` |
| `rtl/sva/` | bound assertion checkers (simulation list only) |
| `tests/unit/`, `tests/top/` | cocotb testbenches, run by pytest |
| `tests/model/` | Python reference model and Hsiao code |
| `tests/sram_models/` | the project's behavioural models of the SRAM macros |
| `tests/cases/`, `tests/fixtures/` | test inputs written here / taken from elsewhere |
| `flow/` | elaboration check, macro black boxes, OpenROAD flow settings (`config.mk`, `constraint.sdc`, `pdn.tcl`) |
| `doc/` | specification |

## Running

Tools: Verilator 5.052, slang, Verible, Yosys 0.69 with `read_slang`,
Python 3.11 with the packages in `tests/requirements.txt`
(`python3 -m pip install -r tests/requirements.txt`).

The test command, which CI runs through `.ci/run`:

    make lint test elab

- `make lint`: Verilator `-Wall` and slang (`-Werror`) on the whole design
  with its checkers and macro models, and Verible's format check on every
  SystemVerilog file. Waivers are all in `rtl/lint_waivers.vlt`, each with its
  reason.
- `make test`: every unit and top-level test (pytest running cocotb 2.1 on
  Verilator, in parallel), assertions on, random initial state, fixed seeds.
- `make elab`: Yosys reads the whole design (`read_slang`, macros as black
  boxes) and fails on any latch, combinational loop, undriven or multiply
  driven net, or any Yosys warning it cannot classify.

## Measured targets

Measured by `make test` (the `targets` group of `tests/top/test_top.py`, with
the scrubber running), which prints them at the end of its run and fails when
one is missed. Worst figures of the last run; cycles from the CMD_HI
acknowledge to the DONE interrupt.

| target (requirements) | limit | measured |
|---|---|---|
| element-wise command, R = 256 destination registers | 3R+24 = 792 | 790 |
| element-wise command, R = 64 (worst of add, axpy, partial tail) | 216 | 205 |
| dot product, R = 256 source registers | 2R+24 = 536 | 531 |
| dot product, R = 64 | 152 | 141 |
| longest wait between a channel's slices, eight channels saturated | 400 | 342 |
| scrub sweep of all 512 words | 40,000 | 32,768 |

A bound checker asserts in every top-level test that a command reaching its
FIFO head alone, with nothing running, gets its start decision within 3
cycles (the scheduler's target).

Timing closure at 75 MHz (slow corner) has not been shown; see the known
issues.

## Known issues

- The gather/scatter address unit is not built: GATHER and SCATTER commands
  are rejected with ILLEGAL, and the sticky flags GATHER_OOR/SCATTER_OOR and
  the FLAG interrupt have no source yet.
- Timing closure at 75 MHz is not shown. There is no `make pnr` yet; one
  run of the stock flow through synthesis and floorplan (`flow/config.mk`,
  `flow/constraint.sdc`, started by hand on an earlier snapshot of the RTL)
  met 13.333 ns at the slow corner only with ideal wires and re-buffered
  fanout, worst slack +0.48 ns, and 5,652 of 17,837 endpoints under 2 ns of
  slack. The longest paths: the lane datapath's first stage (per-channel
  command select, operand select and the 16x16 multiply), the CMD_HI push
  decode into the FIFO payload write enables, the start check (candidate
  through the group checker into the channel state), and the dot-product sum
  into the encoder. Real wires will make them negative; they need RTL
  changes (earlier operand selection, pre-decoded push enables, a registered
  verdict or pre-computed tails).
- Place and route and the gate-level reset check from unknown state have not
  been run; the synthesised netlist's flop count (all TMR copies kept) was
  read by hand from that one run, not by a make target.
- Coverage, formal proofs and mutation testing (the requirements' second CI
  tier) are not built yet.
- The element-wise latency has 2 cycles of margin at R = 256 (790 of 792);
  fix write-backs caused by upsets during a command take port slots too and
  can use that margin up.
- A correctable error in a command FIFO entry is corrected and written back
  into its slot once the entry is at the head; entries behind the head are
  repaired only when they reach it, and FIFO corrections are not counted in
  the global page.
- Bound checkers without a reset-seen guard (the TMR register's, for
  example) can fire on random initial state if a testbench clocks the design
  before it drives reset, so a testbench must drive reset before its first
  clock edge; the fixed seeds of `make test` pass.
- The Wishbone master of cocotbext-wishbone keeps one request in flight, so
  the top-level tests drive back-to-back pipelined traffic with their own
  small master and use cocotbext-wishbone's for one test only.
