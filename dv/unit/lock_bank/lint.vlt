`verilator_config
// ============================================================================
// lint.vlt
// Lint waivers for the lock bank and waiter alone
// ============================================================================

// Package constants and helpers serve the other units, not these two.
lint_off -rule UNUSEDPARAM -file "*rtl/sau_pkg.sv"
