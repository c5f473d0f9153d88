`verilator_config
// Lint waivers for verilator -Wall, each with its reason

// Package constants are shared by every unit, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/common/cmr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/cmr_const_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/cmr_pbch_pkg.sv"
