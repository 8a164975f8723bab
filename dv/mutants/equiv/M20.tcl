# ============================================================================
# M20.tcl
# Drain unit against its M20 copy
# ============================================================================

# The mutated copy lies below the build folder that make was given, which
# make passes on as BUILD; without one it uses its default.
if {[info exists ::env(BUILD)] && $::env(BUILD) ne ""} {
  set build $::env(BUILD)
} else {
  set build build
}
set mutant [file join $build mutants M20 rtl]

foreach source [list $mutant/sau_pkg.sv $mutant/sau_drain.sv] {
  if {![file exists $source]} {
    error "M20.tcl: $source is missing, run make mutants first"
  }
}

# ============================================================================
# Designs
# ============================================================================
yosys read_slang rtl/sau_pkg.sv rtl/sau_drain.sv --top sau_drain
yosys prep -top sau_drain
yosys rename sau_drain gold
yosys design -stash gold

yosys read_slang $mutant/sau_pkg.sv $mutant/sau_drain.sv --top sau_drain
yosys prep -top sau_drain
yosys rename sau_drain gate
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
