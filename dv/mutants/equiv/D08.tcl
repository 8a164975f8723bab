# ============================================================================
# D08.tcl
# Queue against its D08 copy
# ============================================================================

# The mutated copy lies below the build folder that make was given, which
# make passes on as BUILD; without one it uses its default.
if {[info exists ::env(BUILD)] && $::env(BUILD) ne ""} {
  set build $::env(BUILD)
} else {
  set build build
}
set mutant [file join $build mutants D08 rtl]

foreach source [list $mutant/sau_dispatch_pkg.sv $mutant/sau_dispatch_queue.sv] {
  if {![file exists $source]} {
    error "D08.tcl: $source is missing, run make mutants first"
  }
}

# ============================================================================
# Designs
# ============================================================================
yosys read_slang rtl/sau_dispatch_pkg.sv rtl/sau_dispatch_queue.sv --top sau_dispatch_queue
yosys prep -top sau_dispatch_queue
yosys memory_map
yosys opt_clean
yosys rename sau_dispatch_queue gold
yosys design -stash gold

# The mutated line names an entry past the end of the array, which the
# front end refuses unless the out-of-range warning is lowered.
yosys read_slang -Wno-index-oob $mutant/sau_dispatch_pkg.sv $mutant/sau_dispatch_queue.sv --top sau_dispatch_queue
yosys prep -top sau_dispatch_queue
yosys memory_map
yosys opt_clean
yosys rename sau_dispatch_queue gate
yosys design -stash gate

# ============================================================================
# Proof
# ============================================================================
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
# Both sides are optimized first, so the constant select folds away and
# the structural pass merges most of the two designs before the SAT pass.
yosys opt -full gold
yosys opt -full gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys async2sync
yosys equiv_struct
yosys equiv_simple
yosys equiv_induct
yosys equiv_status -assert
