# ============================================================================
# signoff_report.tcl
# Slack, design rules and routed nets of the final layout
# ============================================================================

set report_path $::env(REPORTS_DIR)/6_signoff.rpt
set channel     [open $report_path w]

# Worst slack over every endpoint of one corner and one side, with the sum
# and count of the failing ones. A side with no timed path is an error,
# because a missing figure must never read as a pass.
proc endpoint_slack {corner delay args} {
  set ends [find_timing_paths -corner $corner -path_delay $delay \
              -group_path_count 1000000 -endpoint_path_count 1 {*}$args]
  if {[llength $ends] == 0} {
    error "signoff_report.tcl: no $delay path at corner $corner $args"
  }
  set worst ""
  set total 0.0
  set failing 0
  foreach end $ends {
    set slack [get_property $end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr failing
    }
  }
  return [list $worst $total $failing [llength $ends]]
}

# Data inputs for the port hold lines
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}

# ============================================================================
# Corners
# ============================================================================
# Tops whose settings export LAYOUT_CORNER_LATENCY time each corner's ports
# from that corner's routed tree, and the latency line gives the values.
# The others keep the latencies of their constraints for both corners.
if {[info exists ::env(LAYOUT_CORNER_LATENCY)]} {
  source [file join [file dirname [info script]] tree_latency.tcl]
  puts $channel "latency from tree"
} else {
  puts $channel "latency from constraints"
}

foreach corner $::env(CORNERS) {
  if {[info exists ::env(LAYOUT_CORNER_LATENCY)]} {
    lassign [set_tree_latency $corner] early late
    puts $channel [format "latency %-3s early %10.2f late %10.2f" $corner $early $late]
  }

  # Setup and hold
  foreach {side delay} {setup max hold min} {
    lassign [endpoint_slack $corner $delay] worst total failing count
    puts $channel [format "slack %-3s %-5s worst %10.2f total %12.2f failing %6d endpoints %6d" \
                     $corner $side $worst $total $failing $count]
  }

  # Hold of the paths from the data inputs, launched at the virtual clock's
  # early latency, and of the paths into the outputs, captured at its late
  # latency
  foreach {side selection} [list inputs [list -from $data_inputs] outputs [list -to [all_outputs]]] {
    lassign [endpoint_slack $corner min {*}$selection] worst total failing count
    puts $channel [format "port %-3s %-7s hold worst %10.2f failing %6d endpoints %6d" \
                     $corner $side $worst $failing $count]
  }

  # Paths from rst_ni end at the clear and set pins of the flops, so the
  # late side is recovery and the early side removal.
  foreach {side delay} {recovery max removal min} {
    lassign [endpoint_slack $corner $delay -from [get_ports rst_ni]] worst total failing count
    puts $channel [format "reset %-3s %-8s worst %10.2f endpoints %6d" $corner $side $worst $count]
  }
}

# ============================================================================
# Design rules
# ============================================================================
# Counted over both corners against the limits of the libraries
puts $channel [format "drv slew %d capacitance %d fanout %d" \
                 [sta::max_slew_violation_count] \
                 [sta::max_capacitance_violation_count] \
                 [sta::max_fanout_violation_count]]

# ============================================================================
# Routed nets
# ============================================================================
# A signal net with two or more pins and no wire counts as unrouted.
set block    [ord::get_db_block]
set signal   0
set unrouted 0

foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel [format "nets signal %d routed %d unrouted %d" \
                 $signal [expr {$signal - $unrouted}] $unrouted]

# ============================================================================
# Cells, macros and area
# ============================================================================
# Fill and tap cells are left out of the count and the area.
set cells  0
set macros 0
set area   0.0
set dbu    [$block getDbUnitsPerMicron]

foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [string match {TAPCELL*} [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $channel [format "cells %d macros %d area %.1f" $cells $macros $area]

close $channel
puts "signoff_report.tcl: wrote $report_path"
