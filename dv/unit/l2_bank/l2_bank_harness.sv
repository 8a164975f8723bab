// ============================================================================
// l2_bank_harness.sv
// One L2 bank under test, wired to the bench
// ============================================================================
module l2_bank_harness
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg = L2FullCfg
) (
  l2_bank_if bus
);

  localparam int unsigned NumPorts = Cfg.num_ports;

  sau_l2_inv_t     [NumPorts-1:0] inv;
  sau_l2_inv_ack_t [NumPorts-1:0] inv_ack;

  sau_l2_bank #(
    .Cfg (Cfg),
    .Bank(0)
  ) u_bank (
    .clk_i           (bus.clk),
    .rst_ni          (bus.rst_n),
    .in_reset_i      (bus.in_reset[NumPorts-1:0]),
    .new_valid_i     (bus.new_valid),
    .new_req_i       (bus.new_req),
    .new_accept_o    (bus.new_accept),
    .hazard_o        (bus.hazard),
    .bout_o          (bus.bout),
    .done_o          (bus.done),
    .inv_o           (inv),
    .inv_grant_i     (bus.inv_grant[NumPorts-1:0]),
    .inv_ack_i       (inv_ack),
    .fill_req_o      (bus.fill_req),
    .fill_req_ready_i(bus.fill_req_ready),
    .fill_beat_i     (bus.fill_beat),
    .wb_o            (bus.wb),
    .wb_done_i       (bus.wb_done),
    .walk_i          (bus.walk),
    .walk_ready_o    (bus.walk_ready),
    .walk_result_o   (bus.walk_result),
    .walk_busy_o     (bus.walk_busy),
    .events_o        (bus.events)
  );

  // Ports above the bank's own read as idle
  always_comb begin
    bus.inv = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      bus.inv[port] = inv[port];
      inv_ack[port] = bus.inv_ack[port];
    end
  end

endmodule
