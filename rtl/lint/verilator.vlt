`verilator_config

// Waivers for verilator --lint-only -Wall, each with its reason.

// tf_defs.vh holds the constants of the whole design and every module
// includes all of it, so most of them are unused in any one module.
// A -file match on the include file stops working once several modules
// include it, so the waiver matches the shared TF_ prefix instead.
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'TF_*"

// tf_rr_pass.vh holds the pass kinds and the store geometry of the fill,
// which several rr modules include for a few of them each.
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'RR_PASS_*"
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'RR_FOLD_*"
