// ============================================================================
// sau_l2_lint.vlt
// Lint waivers for the shared L2 build
// ============================================================================
`verilator_config

// The L2 reads the synchronization unit's package only for the atomic ALU's
// control, so the constants of the unit's own fields are unused here.
lint_off -rule UNUSEDPARAM -file "*/sau_pkg.sv"

// The L2 build uses the full configuration, so the formal and layout ones
// are unused.
lint_off -rule UNUSEDPARAM -file "*/sau_l2_pkg.sv" -match "*Parameter is not used: 'L2*Cfg'"
