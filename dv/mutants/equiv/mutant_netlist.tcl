# ============================================================================
# mutant_netlist.tcl
# Elaborated netlist of one module for comparison
# ============================================================================

# Arguments: root of the RTL, module, and the netlist to write
if {$argc != 3} {
  error "mutant_netlist.tcl: expected RTL_ROOT MODULE NETLIST"
}
lassign $argv root module netlist

# ============================================================================
# Sources
# ============================================================================
set path [file join $root $module.sv]
if {![file exists $path]} {
  error "mutant_netlist.tcl: $path is missing"
}
set channel [open $path r]
set text [read $channel]
close $channel

set sources {}
foreach {match package} [regexp -all -inline {import\s+(\w+)::} $text] {
  set source [file join $root $package.sv]
  if {$source ni $sources} {
    lappend sources $source
  }
}
lappend sources $path

# ============================================================================
# Netlist
# ============================================================================
# The module keeps its default parameters, which are the full configuration.
# Assertions are left out as synthesis leaves them out. Source positions are
# removed because the two copies lie in different folders.
yosys read_slang -Wno-index-oob -D SYNTHESIS {*}$sources --top $module
yosys hierarchy -top $module
yosys proc
yosys flatten
yosys opt -full
yosys opt_clean -purge
yosys rename $module netlist
yosys setattr -unset src
yosys setattr -mod -unset src
yosys write_rtlil $netlist
