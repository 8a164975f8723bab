// ============================================================================
// sau_l2.sv
// Shared L2 top
// ============================================================================
module sau_l2
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg   = L2FullCfg,
  parameter type         req_t = sau_l2_req_t,
  parameter type         rsp_t = sau_l2_rsp_t,

  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumBanks = Cfg.num_banks,
  localparam int unsigned ApbDataW = 32
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic [NumPorts-1:0] req_rst_ni,

  // Request ports
  input  logic [NumPorts-1:0] req_valid_i,
  output logic [NumPorts-1:0] req_ready_o,
  input  req_t [NumPorts-1:0] req_i,

  // Response ports
  output logic [NumPorts-1:0] rsp_valid_o,
  input  logic [NumPorts-1:0] rsp_ready_i,
  output rsp_t [NumPorts-1:0] rsp_o,

  // Drain handshake
  input  logic [NumPorts-1:0] drain_req_i,
  output logic [NumPorts-1:0] drain_ack_o,

  // AXI4 write address
  output logic [  AxiIdW-1:0] m_axi_awid_o,
  output logic [AxiAddrW-1:0] m_axi_awaddr_o,
  output logic [         7:0] m_axi_awlen_o,
  output logic [         2:0] m_axi_awsize_o,
  output logic [         1:0] m_axi_awburst_o,
  output logic                m_axi_awlock_o,
  output logic [         3:0] m_axi_awcache_o,
  output logic [         2:0] m_axi_awprot_o,
  output logic [         3:0] m_axi_awqos_o,
  output logic                m_axi_awvalid_o,
  input  logic                m_axi_awready_i,

  // AXI4 write data
  output logic [  AxiDataW-1:0] m_axi_wdata_o,
  output logic [AxiDataW/8-1:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,

  // AXI4 write response
  input  logic [AxiIdW-1:0] m_axi_bid_i,
  input  logic [       1:0] m_axi_bresp_i,
  input  logic              m_axi_bvalid_i,
  output logic              m_axi_bready_o,

  // AXI4 read address
  output logic [  AxiIdW-1:0] m_axi_arid_o,
  output logic [AxiAddrW-1:0] m_axi_araddr_o,
  output logic [         7:0] m_axi_arlen_o,
  output logic [         2:0] m_axi_arsize_o,
  output logic [         1:0] m_axi_arburst_o,
  output logic                m_axi_arlock_o,
  output logic [         3:0] m_axi_arcache_o,
  output logic [         2:0] m_axi_arprot_o,
  output logic [         3:0] m_axi_arqos_o,
  output logic                m_axi_arvalid_o,
  input  logic                m_axi_arready_i,

  // AXI4 read data
  input  logic [  AxiIdW-1:0] m_axi_rid_i,
  input  logic [AxiDataW-1:0] m_axi_rdata_i,
  input  logic [         1:0] m_axi_rresp_i,
  input  logic                m_axi_rlast_i,
  input  logic                m_axi_rvalid_i,
  output logic                m_axi_rready_o,

  // Interrupt and APB
  output logic                  irq_o,
  input  logic                  psel_i,
  input  logic                  penable_i,
  input  logic                  pwrite_i,
  input  logic [  ApbAddrW-1:0] paddr_i,
  input  logic [  ApbDataW-1:0] pwdata_i,
  input  logic [ApbDataW/8-1:0] pstrb_i,
  input  logic [           2:0] pprot_i,
  output logic [  ApbDataW-1:0] prdata_o,
  output logic                  pready_o,
  output logic                  pslverr_o
);

  // ==========================================================================
  // Unit connections
  // ==========================================================================
  // Ingress
  logic                [NumPorts-1:0]                       in_reset;
  logic                [NumPorts-1:0][ResetEpochW-1:0]      reset_epoch;
  logic                [NumPorts-1:0]                       store_hs;
  logic                [NumPorts-1:0][            1:0][2:0] discard;
  logic                [NumPorts-1:0]                       reserve;
  logic                [NumPorts-1:0]                       reserve_line;
  logic                [NumBanks-1:0]                       new_valid;
  sau_l2_breq_t        [NumBanks-1:0]                       new_req;

  // Banks
  logic                [NumBanks-1:0]                       new_accept;
  sau_l2_hazard_t      [NumBanks-1:0]                       hazard;
  sau_l2_hazard_t      [NumBanks-1:0]                       hazard_next;
  sau_l2_bout_t        [NumBanks-1:0]                       bout;
  sau_l2_bout_t        [NumBanks-1:0]                       bout_next;
  sau_l2_done_t        [NumBanks-1:0]                       done;
  sau_l2_inv_t         [NumBanks-1:0][   NumPorts-1:0]      inv;
  sau_l2_fill_req_t    [NumBanks-1:0]                       fill_req;
  sau_l2_wb_t          [NumBanks-1:0]                       wb;
  logic                [NumBanks-1:0]                       walk_ready;
  sau_l2_walk_result_t [NumBanks-1:0]                       walk_result;
  logic                [NumBanks-1:0]                       walk_busy;
  sau_l2_events_t      [NumBanks-1:0]                       events;

  // Responses
  logic                [NumBanks-1:0][   NumPorts-1:0]      inv_grant;
  sau_l2_inv_ack_t     [NumBanks-1:0][   NumPorts-1:0]      inv_ack;
  logic                [NumPorts-1:0][            3:0]      room;

  // Drain
  logic                [NumPorts-1:0]                       drain_epoch;

  // Memory port
  logic                [NumBanks-1:0]                       fill_req_ready;
  sau_l2_fill_beat_t   [NumBanks-1:0]                       fill_beat;
  sau_l2_wb_done_t     [NumBanks-1:0]                       wb_done;
  sau_l2_bus_err_t     [         1:0]                       bus_err;

  // Maintenance
  logic                                                     maint_cmd_valid;
  sau_l2_maint_e                                            maint_cmd;
  logic                                                     maint_busy;
  logic                                                     maint_done;
  sau_l2_walk_t        [NumBanks-1:0]                       walk;

  // ==========================================================================
  // Ingress
  // ==========================================================================
  sau_l2_ingress #(
    .Cfg  (Cfg),
    .req_t(req_t)
  ) u_ingress (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_rst_ni    (req_rst_ni),
    .req_valid_i   (req_valid_i),
    .req_ready_o   (req_ready_o),
    .req_i         (req_i),
    .in_reset_o    (in_reset),
    .reset_epoch_o (reset_epoch),
    .drain_epoch_i (drain_epoch),
    .store_hs_o    (store_hs),
    .discard_o     (discard),
    .room_i        (room),
    .reserve_o     (reserve),
    .reserve_line_o(reserve_line),
    .new_valid_o   (new_valid),
    .new_req_o     (new_req),
    .new_accept_i  (new_accept),
    .hazard_i      (hazard),
    .hazard_next_i (hazard_next),
    .done_i        (done)
  );

  // ==========================================================================
  // Banks
  // ==========================================================================
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    sau_l2_bank #(
      .Cfg (Cfg),
      .Bank(b)
    ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_reset_i      (in_reset),
      .new_valid_i     (new_valid[b]),
      .new_req_i       (new_req[b]),
      .new_accept_o    (new_accept[b]),
      .hazard_o        (hazard[b]),
      .hazard_next_o   (hazard_next[b]),
      .bout_o          (bout[b]),
      .bout_next_o     (bout_next[b]),
      .done_o          (done[b]),
      .inv_o           (inv[b]),
      .inv_grant_i     (inv_grant[b]),
      .inv_ack_i       (inv_ack[b]),
      .fill_req_o      (fill_req[b]),
      .fill_req_ready_i(fill_req_ready[b]),
      .fill_beat_i     (fill_beat[b]),
      .wb_o            (wb[b]),
      .wb_done_i       (wb_done[b]),
      .walk_i          (walk[b]),
      .walk_ready_o    (walk_ready[b]),
      .walk_result_o   (walk_result[b]),
      .walk_busy_o     (walk_busy[b]),
      .events_o        (events[b])
    );
  end

  // ==========================================================================
  // Responses
  // ==========================================================================
  sau_l2_resp #(
    .Cfg  (Cfg),
    .rsp_t(rsp_t)
  ) u_resp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .in_reset_i    (in_reset),
    .reset_epoch_i (reset_epoch),
    .bout_i        (bout),
    .bout_next_i   (bout_next),
    .inv_i         (inv),
    .inv_grant_o   (inv_grant),
    .inv_ack_o     (inv_ack),
    .reserve_i     (reserve),
    .reserve_line_i(reserve_line),
    .room_o        (room),
    .rsp_valid_o   (rsp_valid_o),
    .rsp_ready_i   (rsp_ready_i),
    .rsp_o         (rsp_o)
  );

  // ==========================================================================
  // Drain
  // ==========================================================================
  sau_l2_drain #(
    .Cfg(Cfg)
  ) u_drain (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .drain_req_i  (drain_req_i),
    .drain_ack_o  (drain_ack_o),
    .drain_epoch_o(drain_epoch),
    .store_hs_i   (store_hs),
    .done_i       (done),
    .discard_i    (discard)
  );

  // ==========================================================================
  // Memory port
  // ==========================================================================
  sau_l2_axi #(
    .Cfg(Cfg)
  ) u_axi (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .fill_req_i      (fill_req),
    .fill_req_ready_o(fill_req_ready),
    .fill_beat_o     (fill_beat),
    .wb_i            (wb),
    .wb_done_o       (wb_done),
    .bus_err_o       (bus_err),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awlock_o  (m_axi_awlock_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_awqos_o   (m_axi_awqos_o),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arlock_o  (m_axi_arlock_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_arqos_o   (m_axi_arqos_o),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o)
  );

  // ==========================================================================
  // Maintenance
  // ==========================================================================
  sau_l2_maint #(
    .Cfg(Cfg)
  ) u_maint (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_valid_i  (maint_cmd_valid),
    .cmd_i        (maint_cmd),
    .busy_o       (maint_busy),
    .done_o       (maint_done),
    .walk_o       (walk),
    .walk_ready_i (walk_ready),
    .walk_result_i(walk_result),
    .walk_busy_i  (walk_busy)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  sau_l2_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .prdata_o         (prdata_o),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o),
    .irq_o            (irq_o),
    .maint_cmd_valid_o(maint_cmd_valid),
    .maint_cmd_o      (maint_cmd),
    .maint_busy_i     (maint_busy),
    .maint_done_i     (maint_done),
    .bus_err_i        (bus_err),
    .events_i         (events)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) !req_rst_ni[p] |-> !req_ready_o[p])
    else $error("port %0d ready while in reset", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !req_rst_ni[p] |-> !rsp_valid_o[p])
    else $error("port %0d response valid while in reset", p);
  end

  assert property (@(posedge clk_i) !rst_ni |-> req_ready_o == '0)
  else $error("request accepted during the block reset");
  // verilog_format: on
`endif

endmodule
