`verilator_config
// Package constants that only other units use
lint_off -rule UNUSEDPARAM -file "*rtl/sau_pkg.sv"
