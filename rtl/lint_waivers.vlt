`verilator_config
// Waivers of the design's Verilator -Wall lint, each with its reason: none at
// present (the lint targets run with -Wall and no suppression).

