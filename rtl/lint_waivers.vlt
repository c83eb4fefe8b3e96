`verilator_config
// Every waiver of the design's Verilator -Wall lint, each with its reason.

// The sticky-flag bit positions are set by the gather/scatter address unit,
// which is not built yet; the scheduler carries the flags field without a
// source until then.
lint_off -rule UNUSEDPARAM -file "*iv_pkg.sv" -match "*FlagGatherOor*"
lint_off -rule UNUSEDPARAM -file "*iv_pkg.sv" -match "*FlagScatterOor*"
