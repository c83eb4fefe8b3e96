`verilator_config
// Every waiver of the design's Verilator -Wall lint, each with its reason.

// The package holds constants for every unit; a lint of one unit, or of the
// design before the gather/scatter unit exists, does not use all of them.
lint_off -rule UNUSEDPARAM -file "*iv_pkg.sv"
