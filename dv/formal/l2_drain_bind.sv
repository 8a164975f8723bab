// ============================================================================
// l2_drain_bind.sv
// Drain property bound into the L2 drain unit
// ============================================================================
bind sau_l2_drain sau_l2_drain_props #(
    .Cfg(Cfg)
) u_drain_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .drain_req_i  (drain_req_i),
    .drain_ack_i  (drain_ack_o),
    .drain_epoch_i(drain_epoch_o),
    .store_hs_i   (store_hs_i),
    .done_i       (done_i),
    .discard_i    (discard_i)
);
