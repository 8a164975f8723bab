# ============================================================================
# sau_fabric.sdc
# Timing constraints of the fabric build
# ============================================================================

# ============================================================================
# Clock
# ============================================================================
# ASAP7 libraries count time in picoseconds
set clock_period 2222

# The fabric build is not laid out, so it takes the insertion delay at WC
# of its laid-out fabric interface (make pnr-fabric)
set insertion_late  421
set insertion_early 413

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

# The clock is ideal before layout, so 100 ps of setup uncertainty stands in
# for the skew and jitter of the clock tree. It also keeps every path at
# least 100 ps inside the period, which synthesis would otherwise give back
# for area. The virtual clock captures the outputs and takes the same
# figure.
set_clock_uncertainty -setup 100 [get_clocks {clk_i clk_virtual}]

# ============================================================================
# Port budgets
# ============================================================================
# The interconnect's channel ends, the L2 and the APB master are taken to
# launch from their own registers and to capture into registers, with a
# cluster-wide wire on the way. They get 30% of the period at most and at
# least the 5% of a bare clock-to-output time, as in the cluster build.
set input_max  [expr {0.30 * $clock_period}]
set input_min  [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

set data_inputs [get_ports {
  req_rst_ni
  fab_req_valid_i
  fab_req_i
  fab_rsp_ready_i
  drain_ack_i
  frame_pulse_i
  psel_i
  penable_i
  pwrite_i
  paddr_i
  pwdata_i
  pstrb_i
  pprot_i
}]

set data_outputs [get_ports {
  fab_req_ready_o
  fab_rsp_valid_o
  fab_rsp_o
  drain_req_o
  time_o
  db_irq_o
  sup_irq_o
  starve_o
  prdata_o
  pready_o
  pslverr_o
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
# The block reset is asserted asynchronously, and before placement its net
# is one unbuffered wire to every flop, so a timed path from rst_ni would
# only report that fan-out. It therefore gets no port delay and is cut here.
# The release must be timed as recovery and removal after the reset tree is
# built, which this cut does not cover.
set_false_path -from [get_ports rst_ni]
