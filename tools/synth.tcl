# ============================================================================
# synth.tcl
# Synthesis and timing reports for gatesyn
# ============================================================================

# ============================================================================
# Arguments
# ============================================================================
array set option {
  -top      ""
  -files    ""
  -sdc      ""
  -out      ""
  -threads  1
  -libs     ""
  -dont_use ""
  -units    ""
}

if {[llength $argv] % 2} {
  error "synth.tcl: options come in name and value pairs"
}
foreach {name value} $argv {
  if {![info exists option($name)]} {
    error "synth.tcl: unknown option $name"
  }
  set option($name) $value
}
foreach name {-top -files -sdc -out -libs} {
  if {$option($name) eq ""} {
    error "synth.tcl: $name is missing"
  }
}

set top $option(-top)
set out $option(-out)

# ============================================================================
# Design file list
# ============================================================================
proc read_file_list {path} {
  set files {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend files $line
  }
  close $channel
  return $files
}

# ============================================================================
# Libraries, design and constraints
# ============================================================================
set_thread_count $option(-threads)

# The first library sets the time unit, so the macros must come last
foreach library $option(-libs) {
  read_liberty $library
}
if {$option(-dont_use) ne ""} {
  set_dont_use -quiet $option(-dont_use)
}

read_rtl -top $top {*}[read_file_list $option(-files)]

# Units keep their borders, so every cell and path point names its unit
if {$option(-units) ne ""} {
  set_keep_hierarchy {*}$option(-units)
}

# Registers store the value of their source, so the netlist stays
# comparable register by register.
set_design_rules -same_polarity

read_sdc $option(-sdc)

# ============================================================================
# Synthesis
# ============================================================================
synthesize

write_netlist $out/$top.v

# ============================================================================
# Timing reports
# ============================================================================
report_results                       > $out/results.rpt
report_worst_slack -max -digits 1    > $out/worst_slack.rpt
report_tns -max -digits 1            > $out/tns.rpt
report_checks -path_count 10 -format end -digits 1 > $out/endpoints.rpt
report_checks -path_count 10 -digits 1             > $out/paths.rpt
report_estimate                      > $out/estimate.rpt

# ============================================================================
# Worst endpoint per unit
# ============================================================================
# Endpoints are grouped by the kept instance that holds them, with indexes
# folded, so the four lock banks or eight lanes share one line.
set endpoint_limit 5000
report_checks -path_count $endpoint_limit -format end -digits 1 > $out/endpoints_all.rpt

set unit_worst [dict create]
set unit_failing [dict create]
set channel [open $out/endpoints_all.rpt r]
foreach line [split [read $channel] "\n"] {
  if {![regexp {^Endpoint (\S+), slack ([-0-9.]+), from (\S+)} $line -> end slack start]} {
    continue
  }
  set group [expr {[string first "/" $end] < 0 ? "(ports)" : [lindex [split $end "/"] 0]}]
  regsub -all {\[[0-9]+\]} $group {[*]} group
  if {![dict exists $unit_worst $group]} {
    dict set unit_worst   $group [list $slack $start $end]
    dict set unit_failing $group 0
  }
  if {$slack < 0} {
    dict incr unit_failing $group
  }
}
close $channel

set channel [open $out/unit_slack.rpt w]
puts $channel "worst endpoint of each unit among the $endpoint_limit worst endpoints"
foreach group [dict keys $unit_worst] {
  lassign [dict get $unit_worst $group] slack start end
  puts $channel [format "%-44s %9s %6d failing" $group $slack [dict get $unit_failing $group]]
  puts $channel "    from $start"
  puts $channel "    to   $end"
}
close $channel

# Full worst path of each unit, to show how much of it lies in the unit
close [open $out/unit_paths.rpt w]
foreach group [dict keys $unit_worst] {
  lassign [dict get $unit_worst $group] slack start end
  set channel [open $out/unit_paths.rpt a]
  puts $channel "== $group"
  close $channel
  report_checks -to [list $end] -digits 1 >> $out/unit_paths.rpt
}

# ============================================================================
# Cell count per unit
# ============================================================================
report_cell_usage > $out/cells.rpt

# Own cells and child instances of every module in the usage report
proc read_usage {path} {
  set own      [dict create]
  set area     [dict create]
  set children [dict create]
  set module   ""
  set in_list  0
  set channel  [open $path r]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^=== (.+) ===$} $line -> name]} {
      set module  [expr {$name eq "design hierarchy" ? "" : $name}]
      set in_list 0
      if {$module ne ""} {
        dict set children $module {}
      }
      continue
    }
    if {$module eq ""} {
      continue
    }
    if {![dict exists $own $module] &&
        [regexp {^\s*(\d+)\s+([0-9.]+)\s+cells$} $line -> count cell_area]} {
      dict set own  $module $count
      dict set area $module $cell_area
    } elseif {[regexp {^\s*\d+\s+-\s+submodules$} $line]} {
      set in_list 1
    } elseif {$in_list && [regexp {^\s*(\d+)\s+-\s+(\S+)$} $line -> count child]} {
      dict lappend children $module $child $count
    } else {
      set in_list 0
    }
  }
  close $channel
  return [list $own $area $children]
}

# Variants of one module differ only in their suffix
proc unit_of {module} {
  regsub {(__[0-9a-f]+)?(\$v?[0-9]+)?$} $module "" unit
  return $unit
}

# Cells and area of every unit below one instance of a module
proc add_unit_counts {module copies own area children units_var} {
  upvar $units_var units
  set unit [unit_of $module]
  if {![dict exists $units $unit]} {
    dict set units $unit [list 0 0 0.0]
  }
  lassign [dict get $units $unit] instances cells unit_area
  dict set units $unit [list \
    [expr {$instances + $copies}] \
    [expr {$cells + $copies * [dict get $own $module]}] \
    [expr {$unit_area + $copies * [dict get $area $module]}]]
  foreach {child count} [dict get $children $module] {
    add_unit_counts $child [expr {$copies * $count}] $own $area $children units
  }
}

lassign [read_usage $out/cells.rpt] own area children
if {![dict exists $own $top]} {
  error "synth.tcl: no cell count for $top in $out/cells.rpt"
}

set units [dict create]
add_unit_counts $top 1 $own $area $children units

set total_cells 0
set total_area  0.0
set channel [open $out/units.rpt w]
puts $channel [format "%-20s %9s %10s %12s" unit instances cells area_um2]
foreach unit [lsort [dict keys $units]] {
  lassign [dict get $units $unit] instances cells unit_area
  puts $channel [format "%-20s %9d %10d %12.1f" $unit $instances $cells $unit_area]
  incr total_cells $cells
  set total_area [expr {$total_area + $unit_area}]
}
puts $channel [format "%-20s %9s %10d %12.1f" total "" $total_cells $total_area]
close $channel
