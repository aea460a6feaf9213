`verilator_config

// Waivers for verilator --lint-only -Wall, each with its reason.

// tf_defs.vh holds the constants of the whole design and every module
// includes all of it, so most of them are unused in any one module.
lint_off -rule UNUSEDPARAM -file "*/tf_defs.vh"
