# ============================================================================
# sau_l2.sdc
# Timing constraints of the laid-out shared L2
# ============================================================================

# ============================================================================
# Clock
# ============================================================================
# ASAP7 libraries count time in picoseconds
set clock_period 2222

# Estimated insertion delay. No clock tree of the L2 has been built yet, so
# the figures are those of the last full-size cluster layout with its 32
# macros: the longest at WC for the late side and the shortest at BC for
# the early side.
set insertion_late  449
set insertion_early 245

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
# The cores, the accelerators, the synchronization unit, the AXI
# interconnect and the APB master launch from and capture into their own
# registers across a cluster-wide wire. They take 30% of the period at most
# and at least a bare clock-to-output time of 5%.
set input_max  [expr {0.30 * $clock_period}]
set input_min  [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

set data_inputs [get_ports {
  rst_ni
  req_rst_ni
  req_valid_i
  req_i
  rsp_ready_i
  drain_req_i
  m_axi_awready_i
  m_axi_wready_i
  m_axi_bid_i
  m_axi_bresp_i
  m_axi_bvalid_i
  m_axi_arready_i
  m_axi_rid_i
  m_axi_rdata_i
  m_axi_rresp_i
  m_axi_rlast_i
  m_axi_rvalid_i
  psel_i
  penable_i
  pwrite_i
  paddr_i
  pwdata_i
  pstrb_i
  pprot_i
}]

set data_outputs [get_ports {
  req_ready_o
  rsp_valid_o
  rsp_o
  drain_ack_o
  m_axi_awid_o
  m_axi_awaddr_o
  m_axi_awlen_o
  m_axi_awsize_o
  m_axi_awburst_o
  m_axi_awlock_o
  m_axi_awcache_o
  m_axi_awprot_o
  m_axi_awqos_o
  m_axi_awvalid_o
  m_axi_wdata_o
  m_axi_wstrb_o
  m_axi_wlast_o
  m_axi_wvalid_o
  m_axi_bready_o
  m_axi_arid_o
  m_axi_araddr_o
  m_axi_arlen_o
  m_axi_arsize_o
  m_axi_arburst_o
  m_axi_arlock_o
  m_axi_arcache_o
  m_axi_arprot_o
  m_axi_arqos_o
  m_axi_arvalid_o
  m_axi_rready_o
  irq_o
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
# The block reset reaches every flop on one unbuffered net until placement
# has built its buffer tree, so its paths are cut here. The cut is removed
# ahead of clock tree synthesis, and from then on the release is timed as
# recovery and removal against the propagated clock.
set_false_path -from [get_ports rst_ni]
