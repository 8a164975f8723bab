# ============================================================================
# macro_banks.tcl
# L2 macros in one column per bank
# ============================================================================

# The macro pins sit on M4 at the left edge, close to the power stripes.
# Where an M5 track crosses a pin, the router drops a via there and its M4
# enclosure can break the spacing to the stripe. The macros are therefore
# kept unflipped, with each left edge 12 nm past an M5 track (pitch 48 nm,
# offset 12 nm), as in the cluster's macro array.
set track_pitch  0.048
set track_offset 0.012
set edge_offset  0.012

# Columns take at most this share of the core height. The channel to the
# left of every column holds the cells in front of its pins.
set column_share 0.9
set channel      40.0

set block    [ord::get_db_block]
set core     [$block getCoreArea]
set core_x   [ord::dbu_to_microns [$core xMax]]
set core_y0  [ord::dbu_to_microns [$core yMin]]
set core_y1  [ord::dbu_to_microns [$core yMax]]
set limit    [expr {$column_share * ($core_y1 - $core_y0)}]

# ============================================================================
# Macros by bank
# ============================================================================
# Within a bank the data macros come first, then the tag macro and the
# sharer register files, each group in name order.
proc macro_rank {instance} {
  switch -glob [[$instance getMaster] getName] {
    fakeram7_256x256  { return 0 }
    fakeram7_64x256   { return 1 }
    default           { return 2 }
  }
}

proc macro_order {a b} {
  set rank [expr {[macro_rank $a] - [macro_rank $b]}]
  if {$rank != 0} {
    return $rank
  }
  return [string compare [$a getName] [$b getName]]
}

set banks {}
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} {
    continue
  }
  # Names from the netlist keep the escapes of their brackets
  if {![regexp {g_bank\\?\[(\d+)\\?\]} [$instance getName] -> bank]} {
    error "macro_banks.tcl: [$instance getName] belongs to no bank"
  }
  dict lappend banks $bank $instance
}
if {[dict size $banks] == 0} {
  error "macro_banks.tcl: the design holds no macro"
}

# ============================================================================
# Columns
# ============================================================================
# Every bank starts a column of its own, and a bank taller than the limit
# continues in the next column. Each column is as wide as its widest macro.
set columns {}
foreach bank [lsort -integer [dict keys $banks]] {
  set column {}
  set height 0.0
  foreach instance [lsort -command macro_order [dict get $banks $bank]] {
    set master [$instance getMaster]
    set macro_height [ord::dbu_to_microns [$master getHeight]]
    if {[llength $column] > 0 && $height + $macro_height > $limit} {
      lappend columns $column
      set column {}
      set height 0.0
    }
    lappend column $instance
    set height [expr {$height + $macro_height}]
  }
  lappend columns $column
}

puts "macro_banks.tcl: [dict size $banks] banks in [llength $columns] columns"

# ============================================================================
# Placement
# ============================================================================
# The first column abuts the right edge of the core, and the macros of a
# column abut each other, because rows narrower than 14 um beside a macro
# get no taps.
set x_right $core_x
foreach column $columns {
  set width  0.0
  set height 0.0
  foreach instance $column {
    set master [$instance getMaster]
    set width  [expr {max($width, [ord::dbu_to_microns [$master getWidth]])}]
    set height [expr {$height + [ord::dbu_to_microns [$master getHeight]]}]
  }

  set x_limit [expr {$x_right - $width}]
  set steps   [expr {floor(($x_limit - $track_offset - $edge_offset) / $track_pitch)}]
  set left    [expr {$track_offset + $edge_offset + $steps * $track_pitch}]
  if {$left - $channel < 0} {
    error "macro_banks.tcl: [llength $columns] columns do not fit the core"
  }

  set centre [expr {($core_y0 + $core_y1) / 2.0}]
  set y      [expr {$track_pitch * floor(($centre - $height / 2.0) / $track_pitch)}]
  foreach instance $column {
    place_macro -macro_name [$instance getName] \
      -location [list [format %.3f $left] [format %.3f $y]] \
      -orientation R0
    set y [expr {$y + [ord::dbu_to_microns [[$instance getMaster] getHeight]]}]
  }

  set x_right [expr {$left - $channel}]
}

# ============================================================================
# Via keep-out beside the pins
# ============================================================================
# The first M5 track inside each macro lies just past its pins. A via
# dropped there can short its M4 enclosure to the first power stripe, so V4
# is barred from the pin ends to past that stripe.
set via_layer [[ord::get_db_tech] findLayer V4]
set keep_out  [ord::microns_to_dbu 0.2]

foreach column $columns {
  foreach instance $column {
    set master    [$instance getMaster]
    set pin_depth 0
    foreach terminal [$master getMTerms] {
      if {[$terminal getSigType] in {POWER GROUND}} {
        continue
      }
      foreach pin [$terminal getMPins] {
        foreach box [$pin getGeometry] {
          set pin_depth [expr {max($pin_depth, [$box xMax])}]
        }
      }
    }
    set box [$instance getBBox]
    odb::dbObstruction_create $block $via_layer \
      [expr {[$box xMin] + $pin_depth}] [$box yMin] \
      [expr {[$box xMin] + $keep_out}]  [$box yMax]
  }
}
