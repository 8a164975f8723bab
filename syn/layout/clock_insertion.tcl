# ============================================================================
# clock_insertion.tcl
# Clock tree insertion delay at every corner
# ============================================================================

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
