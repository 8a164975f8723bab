# ============================================================================
# sau_dispatch.sdc
# Timing constraints of the laid-out job dispatcher
# ============================================================================

# ============================================================================
# Clock
# ============================================================================
# ASAP7 libraries count time in picoseconds
set clock_period 2222

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# ============================================================================
# Port budgets
# ============================================================================
# The requesters, the accelerators, the time base and the APB master launch
# from and capture into their own registers across a cluster-wide wire. They
# take 30% of the period at most and at least a bare clock-to-output time of
# 5%.
set input_max  [expr {0.30 * $clock_period}]
set input_min  [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

set data_inputs [get_ports {
  rst_ni
  src_rst_ni
  acc_rst_ni
  time_i
  req_valid_i
  req_i
  rsp_ready_i
  acc_start_ready_i
  acc_done_valid_i
  acc_done_i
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
  acc_start_valid_o
  acc_start_o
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
# The block reset reaches every flop on one unbuffered net until placement
# has built its buffer tree, so its paths are cut here. The cut is removed
# ahead of clock tree synthesis (reset_timing.tcl), and from then on the
# release is timed as recovery and removal against the propagated clock.
set_false_path -from [get_ports rst_ni]
