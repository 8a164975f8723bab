# ============================================================================
# tree_latency.tcl
# Virtual clock latency from the built clock tree
# ============================================================================

# Shortest and longest rising-edge insertion of clk_i at the register clock
# pins of one corner, read back from the clock latency report. A report
# without them is an error, so that no corner is timed with a stale value.
proc tree_insertion {corner} {
  set path $::env(REPORTS_DIR)/tree_latency_$corner.tmp
  report_clock_latency -clock [get_clocks clk_i] -corner $corner > $path
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  file delete $path

  set rising 0
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "rise -> rise"} {
      set rising 1
    } elseif {$line eq "fall -> fall"} {
      set rising 0
    } elseif {$rising && [regexp {^(\S+)\s+(\S+)\s+latency$} $line -> shortest longest]
              && [string is double -strict $shortest] && [string is double -strict $longest]} {
      return [list $shortest $longest]
    }
  }
  error "tree_latency.tcl: no rising insertion of clk_i at corner $corner"
}

# Ports of one corner timed from its own tree: the neighbours' registers
# hang on the same tree, so the virtual clock reaches them no sooner than
# the shortest insertion and no later than the longest.
proc set_tree_latency {corner} {
  lassign [tree_insertion $corner] early late
  set_clock_latency -min $early [get_clocks clk_virtual]
  set_clock_latency -max $late  [get_clocks clk_virtual]
  return [list $early $late]
}
