// ============================================================================
// sau_mem_bank.sv
// Memory bank of two lanes
// ============================================================================
module sau_mem_bank
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg = SauClusterCfg
) (
  input  logic                                  clk_i,
  // The assertions' disable iff reads the reset, which Verilator counts as a
  // synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  sau_lane_op_t [Cfg.lanes_per_bank-1:0] lane_op_i,
  input  logic         [       Cfg.num_req-1:0] in_reset_i,
  output sau_result_t  [Cfg.lanes_per_bank-1:0] lane_res_o
);

  if (Cfg.lanes_per_bank != 2) begin : g_bad_lanes
    $error("sau_mem_bank: a bank holds two lanes");
  end

  for (genvar lane = 0; lane < Cfg.lanes_per_bank; lane++) begin : g_lane
    sau_mem_lane #(
      .Cfg(Cfg)
    ) u_lane (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .op_i      (lane_op_i[lane]),
      .in_reset_i(in_reset_i),
      .res_o     (lane_res_o[lane])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The ingress accepts at most one request of a requester in a cycle
  a_one_op_per_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_op_i[0].valid && lane_op_i[1].valid |-> (lane_op_i[0].req_id != lane_op_i[1].req_id))
  else $error("requester %0d accepted by both lanes in one cycle", lane_op_i[0].req_id);

  a_one_result_per_requester :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_res_o[0].valid && lane_res_o[1].valid |-> (lane_res_o[0].req_id != lane_res_o[1].req_id))
  else $error("requester %0d answered by both lanes in one cycle", lane_res_o[0].req_id);
`endif

endmodule
