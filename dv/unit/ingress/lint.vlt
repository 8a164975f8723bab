`verilator_config
// Package constants that only other units use
lint_off -rule UNUSEDPARAM -file "*rtl/sau_pkg.sv"
// The block reset also disables the concurrent assertions
lint_off -rule SYNCASYNCNET -file "*rtl/sau_*.sv"
