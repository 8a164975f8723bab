# ============================================================================
# sau_fabric_if.sdc
# Timing constraints of the laid-out fabric interface
# ============================================================================

# ============================================================================
# Clock
# ============================================================================
# ASAP7 libraries count time in picoseconds
set clock_period 2222

# Insertion delay of the clock tree at WC, rising edge, from the clock tree
# report of the previous fabric interface layout (make pnr-fabric): the
# longest for the late side and the shortest for the early side. These are
# the layout's estimate until its own tree is built. From clock tree
# synthesis on the flow takes the new tree's insertion at WC, and sign-off
# times each corner from its own routed tree (layout settings export
# LAYOUT_CORNER_LATENCY).
set insertion_late  536
set insertion_early 496

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# The neighbours' registers hang on the same cluster clock tree, so the port
# budgets are counted from a virtual copy of the clock that reaches them
# with the tree's insertion delay.
create_clock -name clk_virtual -period $clock_period

# The latencies are set for the layout alone, whose settings export
# LAYOUT_CLOCK_LATENCY. Synthesis builds its own estimate of the clock tree
# and already counts port delays on a virtual clock from the clock at the
# registers. A given latency would switch that estimate off, which left
# the cluster build's worst slack before repair 61 ps lower.
#
# Until the tree is built the real clock is ideal and takes the late
# insertion, so register and input paths time as they would with no latency
# at all. The flow propagates the clock after clock tree synthesis, which
# replaces this estimate with the delays of the tree.
if {[info exists ::env(LAYOUT_CLOCK_LATENCY)]} {
  set_clock_latency -max $insertion_late  [get_clocks clk_virtual]
  set_clock_latency -min $insertion_early [get_clocks clk_virtual]
  set_clock_latency $insertion_late [get_clocks clk_i]
}

# Synthesis times the ports from the clock at the registers by its own
# estimate of the tree, so outside the layout the budgets stay on the real
# clock and its figures keep their meaning.
set port_clock clk_i
if {[info exists ::env(LAYOUT_CLOCK_LATENCY)]} {
  set port_clock clk_virtual
}

# ============================================================================
# Port budgets
# ============================================================================
# The channel ends and the core's virtual ports launch from and capture into
# their own registers. Every port gets 30% of the period at most and at least
# a bare clock-to-output time of 5%, as in the cluster build.
set input_max  [expr {0.30 * $clock_period}]
set input_min  [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

set data_inputs [get_ports {
  rst_ni
  req_rst_ni
  fab_req_valid_i
  fab_req_i
  fab_rsp_ready_i
  port_ready_i
  port_rsp_valid_i
  port_rsp_i
  grant_i
}]

set data_outputs [get_ports {
  fab_req_ready_o
  fab_rsp_valid_o
  fab_rsp_o
  port_valid_o
  port_req_o
  advance_hold_o
}]

# Inputs
set_input_delay  -clock $port_clock -max $input_max  $data_inputs
set_input_delay  -clock $port_clock -min $input_min  $data_inputs

# Outputs
set_output_delay -clock $port_clock -max $output_max $data_outputs
set_output_delay -clock $port_clock -min $output_min $data_outputs

# ============================================================================
# Exceptions
# ============================================================================
# The block reset reaches every flop on one unbuffered net until placement
# has built its buffer tree, so its paths are cut here. The cut is removed
# ahead of clock tree synthesis, and from then on the release is timed as
# recovery and removal against the propagated clock.
set_false_path -from [get_ports rst_ni]
