# ============================================================================
# D29.tcl
# Register block against its D29 copy
# ============================================================================

# The mutated copy lies below the build folder that make was given, which
# make passes on as BUILD; without one it uses its default.
if {[info exists ::env(BUILD)] && $::env(BUILD) ne ""} {
  set build $::env(BUILD)
} else {
  set build build
}
set mutant [file join $build mutants D29 rtl]

foreach source [list $mutant/sau_dispatch_pkg.sv $mutant/sau_dispatch_regs.sv] {
  if {![file exists $source]} {
    error "D29.tcl: $source is missing, run make mutants first"
  }
}

# ============================================================================
# Designs
# ============================================================================
yosys read_slang rtl/sau_dispatch_pkg.sv rtl/sau_dispatch_regs.sv --top sau_dispatch_regs
yosys prep -top sau_dispatch_regs
yosys memory_map
yosys opt_clean
yosys rename sau_dispatch_regs gold
yosys design -stash gold

yosys read_slang $mutant/sau_dispatch_pkg.sv $mutant/sau_dispatch_regs.sv --top sau_dispatch_regs
yosys prep -top sau_dispatch_regs
yosys memory_map
yosys opt_clean
yosys rename sau_dispatch_regs gate
yosys design -stash gate

# ============================================================================
# Proof
# ============================================================================
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys async2sync
yosys equiv_simple -seq 2
yosys equiv_induct -seq 2
yosys equiv_status -assert
