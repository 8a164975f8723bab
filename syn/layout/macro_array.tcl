# ============================================================================
# macro_array.tcl
# Register-file macros in columns at the right of the core
# ============================================================================

# The macro pins sit on M4 at the left edge, 24 nm from the power stripes.
# Where an M5 track crosses a pin, the router drops a via there and its M4
# enclosure breaks the spacing to the stripe. The macros are therefore kept
# unflipped, with each left edge 12 nm past an M5 track (pitch 48 nm, offset
# 12 nm), so the pins lie between two tracks.
set track_pitch  0.048
set track_offset 0.012
set edge_offset  0.012

# Columns take at most this share of the core height, and the channel
# between two columns leaves rows of 14 um or more once the halos are taken
# off, so every row there gets tap cells. The extra width is room for the
# hold buffers in front of the pins.
set column_share 0.7
set channel      30.0

set block    [ord::get_db_block]
set core     [$block getCoreArea]
set core_x   [ord::dbu_to_microns [$core xMax]]
set core_y0  [ord::dbu_to_microns [$core yMin]]
set core_y1  [ord::dbu_to_microns [$core yMax]]

set macros {}
foreach instance [$block getInsts] {
  if {[[$instance getMaster] isBlock]} {
    lappend macros $instance
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]
set count  [llength $macros]
if {$count == 0} {
  error "macro_array.tcl: the design holds no macro"
}

# ============================================================================
# Array size
# ============================================================================
set master [[lindex $macros 0] getMaster]
set width  [ord::dbu_to_microns [$master getWidth]]
set height [ord::dbu_to_microns [$master getHeight]]

set rows    [expr {max(1, min($count, int(floor($column_share * ($core_y1 - $core_y0) / $height))))}]
set columns [expr {($count + $rows - 1) / $rows}]
set rows    [expr {($count + $columns - 1) / $columns}]

if {$columns * ($width + $channel) > $core_x} {
  error "macro_array.tcl: $columns columns of $rows macros do not fit the core"
}

# Bottom of every column, centered on the core and on the track pitch
set centre [expr {($core_y0 + $core_y1) / 2.0}]
set bottom [expr {$track_pitch * floor(($centre - $rows * $height / 2.0) / $track_pitch)}]

puts "macro_array.tcl: $count macros in $columns columns of up to $rows"

# ============================================================================
# Placement
# ============================================================================
# Column 0 abuts the right edge of the core, and the macros of a column abut
# each other, because rows narrower than 14 um beside a macro get no taps.
for {set index 0} {$index < $count} {incr index} {
  set instance [lindex $macros $index]
  set column   [expr {$index / $rows}]
  set row      [expr {$index % $rows}]

  set x_limit  [expr {$core_x - $width - $column * ($width + $channel)}]
  set steps    [expr {floor(($x_limit - $track_offset - $edge_offset) / $track_pitch)}]
  set left     [expr {$track_offset + $edge_offset + $steps * $track_pitch}]
  set y        [expr {$bottom + $row * $height}]

  place_macro -macro_name [$instance getName] \
    -location [list [format %.3f $left] [format %.3f $y]] \
    -orientation R0
}

# ============================================================================
# Via keep-out beside the pins
# ============================================================================
# An M5 track lies 12 nm inside each macro past its pins. A via dropped there
# shorts its M4 enclosure to the first power stripe, so V4 is barred from the
# pin ends to past that stripe.
set via_layer [[ord::get_db_tech] findLayer V4]
set pin_width 0.024
set keep_out  0.2

foreach instance $macros {
  set box [$instance getBBox]
  odb::dbObstruction_create $block $via_layer \
    [expr {[$box xMin] + [ord::microns_to_dbu $pin_width]}] [$box yMin] \
    [expr {[$box xMin] + [ord::microns_to_dbu $keep_out]}]  [$box yMax]
}
