# ============================================================================
# signoff_report.tcl
# Per-corner slack and routed nets of the final layout
# ============================================================================

set report_path $::env(REPORTS_DIR)/6_signoff.rpt
set channel     [open $report_path w]

# ============================================================================
# Slack per corner
# ============================================================================
# Every endpoint is visited once per corner and side. A corner with no timed
# path is an error, because a missing figure must not read as a pass.
set path_limit 1000000

foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set ends [find_timing_paths -corner $corner -path_delay $delay \
                -group_path_count $path_limit -endpoint_path_count 1]
    if {[llength $ends] == 0} {
      close $channel
      error "signoff_report.tcl: no $side path at corner $corner"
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
    puts $channel [format "slack %-3s %-5s worst %10.2f total %12.2f failing %6d endpoints %6d" \
                     $corner $side $worst $total $failing [llength $ends]]
  }
}

# ============================================================================
# Reset release
# ============================================================================
# Paths from rst_ni end at the clear pins of the flops, so the late side is
# recovery and the early side removal.
foreach corner $::env(CORNERS) {
  foreach {side delay} {recovery max removal min} {
    set ends [find_timing_paths -from [get_ports rst_ni] -corner $corner -path_delay $delay \
                -group_path_count $path_limit -endpoint_path_count 1]
    if {[llength $ends] == 0} {
      close $channel
      error "signoff_report.tcl: rst_ni has no $side path at corner $corner"
    }
    set worst ""
    foreach end $ends {
      set slack [get_property $end slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    puts $channel [format "reset %-3s %-8s worst %10.2f endpoints %6d" \
                     $corner $side $worst [llength $ends]]
  }
}

# ============================================================================
# Routed nets
# ============================================================================
# A signal net with two or more pins and no wire is counted as unrouted.
set block    [ord::get_db_block]
set signal   0
set unrouted 0

foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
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
# Macros and area
# ============================================================================
set macros 0
foreach instance [$block getInsts] {
  if {[[$instance getMaster] isBlock]} {
    incr macros
  }
}
puts $channel "macros $macros"

set area 0.0
set dbu  [$block getDbUnitsPerMicron]
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller]} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $channel [format "area cells %.1f" $area]

close $channel
puts "signoff_report.tcl: wrote $report_path"
