# ============================================================================
# reset_timing.tcl
# Block reset timed from clock tree synthesis on
# ============================================================================

unset_path_exceptions -from [get_ports rst_ni]

# A cut that survived would leave the release untimed without a message
set reset_paths [find_timing_paths -from [get_ports rst_ni] -path_delay max]
if {[llength $reset_paths] == 0} {
  error "reset_timing.tcl: no timed path starts at rst_ni"
}
puts "reset_timing.tcl: rst_ni paths are timed"
