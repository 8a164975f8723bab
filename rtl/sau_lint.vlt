// ============================================================================
// sau_lint.vlt
// Lint waivers for the shipped builds
// ============================================================================
`verilator_config

// Each build uses one of the three configurations, so the other two are
// always unused.
lint_off -rule UNUSEDPARAM -file "*/sau_pkg.sv" -match "*Parameter is not used: 'Sau*Cfg'"
