// ============================================================================
// sau_cluster_gate.sv
// Cluster top over the layout-size netlist
// ============================================================================
// Stands in for sau_cluster in gate-level runs of the cluster testbench. The
// netlist has no parameters, so any configuration but the layout size stops
// the elaboration.
module sau_cluster
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg   = SauLayoutCfg,
  parameter type      req_t = sau_req_t,
  parameter type      rsp_t = sau_rsp_t
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic       [     Cfg.num_req-1:0]   req_rst_ni,

  // Requester ports
  input  logic       [     Cfg.num_req-1:0]   req_valid_i,
  output logic       [     Cfg.num_req-1:0]   req_ready_o,
  input  req_t       [     Cfg.num_req-1:0]   req_i,
  output logic       [     Cfg.num_req-1:0]   rsp_valid_o,
  output rsp_t       [     Cfg.num_req-1:0]   rsp_o,

  // Broadcast bus
  output sau_bcast_t [Cfg.num_lock_banks-1:0] bcast_o,

  // Drain handshake
  output logic       [     Cfg.num_req-1:0]   drain_req_o,
  input  logic       [     Cfg.num_req-1:0]   drain_ack_i,

  // Time base and interrupts
  input  logic                                frame_pulse_i,
  output logic       [           TimeW-1:0]   time_o,
  output logic       [   Cfg.num_cores-1:0]   db_irq_o,
  output logic                                sup_irq_o,
  output logic                                starve_o,

  // APB
  input  logic                                psel_i,
  input  logic                                penable_i,
  input  logic                                pwrite_i,
  input  logic       [                11:0]   paddr_i,
  input  logic       [                31:0]   pwdata_i,
  input  logic       [                 3:0]   pstrb_i,
  input  logic       [                 2:0]   pprot_i,
  output logic       [                31:0]   prdata_o,
  output logic                                pready_o,
  output logic                                pslverr_o
);

  if (Cfg != SauLayoutCfg) begin : g_bad_cfg
    $error("sau_cluster_gate: the netlist is built at the layout size only");
  end

  if ($bits(req_t) != $bits(sau_req_t) || $bits(rsp_t) != $bits(sau_rsp_t)) begin : g_bad_types
    $error("sau_cluster_gate: the netlist carries the package transfer types");
  end

  sau_cluster_layout u_netlist (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_rst_ni   (req_rst_ni),
    .req_valid_i  (req_valid_i),
    .req_ready_o  (req_ready_o),
    .req_i        (req_i),
    .rsp_valid_o  (rsp_valid_o),
    .rsp_o        (rsp_o),
    .bcast_o      (bcast_o),
    .drain_req_o  (drain_req_o),
    .drain_ack_i  (drain_ack_i),
    .frame_pulse_i(frame_pulse_i),
    .time_o       (time_o),
    .db_irq_o     (db_irq_o),
    .sup_irq_o    (sup_irq_o),
    .starve_o     (starve_o),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .pprot_i      (pprot_i),
    .prdata_o     (prdata_o),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o)
  );

endmodule
