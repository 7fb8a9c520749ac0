`verilator_config
// Lint waivers, each rule with its reason on the line above
// The shaper's write slots follow from its pipeline depth; the checker holds it to these constants
lint_off -rule UNUSEDPARAM -file "*rtl/mz_pkg.sv" -match "*DAC_PER_SYM*"
lint_off -rule UNUSEDPARAM -file "*rtl/mz_pkg.sv" -match "*SHP_PUSH_SLOT*"
