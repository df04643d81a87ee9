`verilator_config
// Waivers for every build, one reason each. A waiver for a few lines goes in
// the source as a lint_off/lint_on comment pair with its reason.

// Every module includes all shared constants, so most go unused in any one.
// The -match form holds even where a source file turns the rule back on.
lint_off -rule UNUSEDPARAM -file "*nbk_defs.vh" -match "*"
