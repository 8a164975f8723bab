# ============================================================================
# mutant_aiger.tcl
# One module at a named configuration as an AIGER file
# ============================================================================

# Arguments: root of the RTL, module, configuration of its package, and the
# prefix of the files to write
if {$argc != 4} {
  error "mutant_aiger.tcl: expected RTL_ROOT MODULE CONFIG PREFIX"
}
lassign $argv root module config prefix
package require json

# ============================================================================
# Sources
# ============================================================================
set path [file join $root $module.sv]
if {![file exists $path]} {
  error "mutant_aiger.tcl: $path is missing"
}
set channel [open $path r]
set text [read $channel]
close $channel

set sources {}
set packages {}
foreach {match package} [regexp -all -inline {import\s+(\w+)::} $text] {
  set source [file join $root $package.sv]
  if {$source ni $sources} {
    lappend sources $source
    lappend packages $package
  }
}
lappend sources $path
set parameter "[lindex $packages 0]::$config"

# ============================================================================
# Reset wrapper
# ============================================================================
# The module's ports are read from its elaboration. The wrapper holds the
# reset asserted in the first cycle, so every register with a reset starts
# from its reset value and the others start free.
yosys read_slang -Wno-index-oob -D SYNTHESIS {*}$sources --top $module -G Cfg=$parameter
yosys hierarchy -top $module
yosys write_json $prefix.ports.json
set channel [open $prefix.ports.json r]
set ports [dict get [json::json2dict [read $channel]] modules $module ports]
close $channel
yosys design -reset

set declarations {}
dict for {name port} $ports {
  set width [llength [dict get $port bits]]
  lappend declarations "    [dict get $port direction] logic \[[expr {$width - 1}]:0\] $name"
}
if {![dict exists $ports clk_i] || ![dict exists $ports rst_ni]} {
  error "mutant_aiger.tcl: $module has no clk_i or rst_ni"
}

set channel [open $prefix.wrapper.sv w]
puts $channel "module mutant_wrapper (\n[join $declarations ",\n"]\n);"
puts $channel "  logic started = 1'b0;"
puts $channel "  always_ff @(posedge clk_i) started <= 1'b1;"
puts $channel "  $module #(.Cfg($parameter)) u_unit (.*, .rst_ni(rst_ni && started));"
puts $channel "endmodule"
close $channel

# ============================================================================
# AIGER
# ============================================================================
# Registers without an initial value get an input each for their first
# value
yosys read_slang -Wno-index-oob -D SYNTHESIS {*}$sources $prefix.wrapper.sv --top mutant_wrapper
yosys hierarchy -top mutant_wrapper
yosys proc
yosys flatten
yosys memory_map
yosys opt -full
yosys async2sync
yosys techmap
yosys opt -fast
yosys dffunmap
yosys aigmap
yosys opt_clean
yosys setundef -zero
yosys write_aiger -zinit -map $prefix.map $prefix.aig
