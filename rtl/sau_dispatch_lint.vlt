// ============================================================================
// sau_dispatch_lint.vlt
// Lint waivers for the job dispatcher build
// ============================================================================
`verilator_config

// The dispatcher build uses the full configuration, so the formal one is
// unused.
lint_off -rule UNUSEDPARAM -file "*/sau_dispatch_pkg.sv" -match "*Parameter is not used: 'DispatchFormalCfg'"

// The package names every field of the time base. The dispatcher reads the
// frame number only through the low bits that form a key, so the width of
// the whole frame field is unused.
lint_off -rule UNUSEDPARAM -file "*/sau_dispatch_pkg.sv" -match "*Parameter is not used: 'FrameW'"
