# ============================================================================
# clock_insertion.tcl
# Clock tree insertion delay at every corner
# ============================================================================

source [file join [file dirname [info script]] tree_latency.tcl]

# The port budgets of the constraints are counted from the insertion delay
# that this report gives, so it is written once the tree is built.
set report_path $::env(REPORTS_DIR)/4_clock_insertion.rpt
set channel     [open $report_path w]
close $channel

foreach corner $::env(CORNERS) {
  set channel [open $report_path a]
  puts $channel "corner $corner"
  close $channel
  report_clock_latency -clock [get_clocks clk_i] -corner $corner >> $report_path
}
puts "clock_insertion.tcl: wrote $report_path"

# Tops timed corner by corner at sign-off leave the constraints' estimate
# here. The rest of the flow times ports from the tree at WC, where setup
# is repaired, and the stage's constraints carry these values on.
if {[info exists ::env(LAYOUT_CORNER_LATENCY)]} {
  lassign [set_tree_latency WC] early late
  puts [format "clock_insertion.tcl: clk_virtual latency from the WC tree, early %.2f late %.2f" $early $late]
}
