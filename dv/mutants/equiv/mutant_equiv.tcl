# ============================================================================
# mutant_equiv.tcl
# One module against its mutated copy
# ============================================================================

# Arguments: mutant id, module, and the folder of the mutated copies
if {$argc < 2 || $argc > 3} {
  error "mutant_equiv.tcl: expected MUTANT MODULE \[MUTANT_DIR\]"
}
lassign $argv mutant module mutant_dir
if {$mutant_dir eq ""} {
  set mutant_dir build/mutants
}
set copy [file join $mutant_dir $mutant rtl]

# ============================================================================
# Sources
# ============================================================================
# The module's own file and the packages that it imports, from the design
# as it is and from the mutated copy
proc module_sources {root module} {
  set path [file join $root $module.sv]
  if {![file exists $path]} {
    error "mutant_equiv.tcl: $path is missing"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel

  set sources {}
  foreach {match package} [regexp -all -inline {import\s+(\w+)::} $text] {
    set source [file join $root $package.sv]
    if {$source ni $sources} {
      if {![file exists $source]} {
        error "mutant_equiv.tcl: $source is missing"
      }
      lappend sources $source
    }
  }
  lappend sources $path
  return $sources
}

set gold_sources [module_sources rtl $module]
set gate_sources [module_sources $copy $module]

# ============================================================================
# Designs
# ============================================================================
# A mutated line may name an entry past the end of an array, which the front
# end refuses unless the out-of-range warning is lowered. The design as it is
# keeps the check.
foreach {side sources options} [list gold $gold_sources {} gate $gate_sources {-Wno-index-oob}] {
  yosys read_slang {*}$options {*}$sources --top $module
  yosys prep -top $module
  yosys memory_map
  yosys opt_clean
  yosys rename $module $side
  yosys design -stash $side
}

# ============================================================================
# Proof
# ============================================================================
# Both sides are optimized first, so constant selects fold away and the
# structural pass merges most of the two designs before the SAT passes.
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys opt -full gold
yosys opt -full gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys async2sync
yosys equiv_struct
yosys equiv_simple -seq 2
yosys equiv_induct -seq 2
yosys equiv_status -assert
