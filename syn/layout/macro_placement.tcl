# ============================================================================
# macro_placement.tcl
# Register-file macros stacked at the right of the core
# ============================================================================

# The macro pins sit on M4 at the left edge, 24 nm from the power stripes.
# Where an M5 track crosses a pin, the router drops a via there and its M4
# enclosure breaks the spacing to the stripe. The macros are therefore kept
# unflipped, with each left edge 12 nm past an M5 track (pitch 48 nm, offset
# 12 nm), so the pins lie between two tracks.
set track_pitch  0.048
set track_offset 0.012
set edge_offset  0.012

set block  [ord::get_db_block]
set core   [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMax]]
set core_y [expr {([ord::dbu_to_microns [$core yMin]] + [ord::dbu_to_microns [$core yMax]]) / 2.0}]

set macros {}
foreach instance [$block getInsts] {
  if {[[$instance getMaster] isBlock]} {
    lappend macros $instance
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]
if {[llength $macros] != 2} {
  error "macro_placement.tcl: expected two macros, found [llength $macros]"
}

# Column at the right edge of the core
# The two macros abut each other and the core edge, because rows narrower
# than 14 um beside a macro get no tap cells.
set master [[lindex $macros 0] getMaster]
set width  [ord::dbu_to_microns [$master getWidth]]
set height [ord::dbu_to_microns [$master getHeight]]

set steps  [expr {floor(($core_x - $width - $track_offset - $edge_offset) / $track_pitch)}]
set left   [expr {$track_offset + $edge_offset + $steps * $track_pitch}]
set bottom [expr {$track_pitch * floor(($core_y - $height) / $track_pitch)}]
set top    [expr {$bottom + $height}]

foreach instance $macros row_bottom [list $top $bottom] {
  place_macro -macro_name [$instance getName] \
    -location [list [format %.3f $left] [format %.3f $row_bottom]] \
    -orientation R0
}

# Via keep-out beside the pins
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
