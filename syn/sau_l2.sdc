# ============================================================================
# sau_l2.sdc
# Timing constraints of the shared L2
# ============================================================================

# ============================================================================
# Clock
# ============================================================================
# ASAP7 libraries count time in picoseconds
set clock_period 2222

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# The clock is ideal before layout, so 100 ps of setup uncertainty stands in
# for the skew and jitter of the clock tree.
set_clock_uncertainty -setup 100 [get_clocks clk_i]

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
set_input_delay  -clock clk_i -max $input_max  $data_inputs
set_input_delay  -clock clk_i -min $input_min  $data_inputs

# Outputs
set_output_delay -clock clk_i -max $output_max $data_outputs
set_output_delay -clock clk_i -min $output_min $data_outputs

# ============================================================================
# Exceptions
# ============================================================================
# The block reset reaches every flop on one unbuffered net before placement,
# so its paths are cut here. Its release is timed as recovery and removal in
# the layout, after the reset tree is built.
set_false_path -from [get_ports rst_ni]
