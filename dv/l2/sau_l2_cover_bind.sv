// ============================================================================
// sau_l2_cover_bind.sv
// Cover point collectors bound into the L2 and its banks
// ============================================================================
bind sau_l2 sau_l2_top_cover #(
    .Cfg(Cfg)
) u_top_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (req_valid_i),
    .req_ready_i  (req_ready_o),
    .rsp_valid_i  (rsp_valid_o),
    .rsp_ready_i  (rsp_ready_i),
    .rsp_i        (rsp_o),
    .drain_req_i  (drain_req_i),
    .drain_ack_i  (drain_ack_o),
    .in_reset_i   (in_reset),
    .reset_epoch_i(reset_epoch),
    .reserve_i    (reserve),
    .store_hs_i   (store_hs),
    .discard_i    (discard),
    .bout_i       (bout),
    .done_i       (done)
);

bind sau_l2_bank sau_l2_bank_cover #(
    .Cfg (Cfg),
    .Bank(Bank)
) u_bank_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_reset_i  (in_reset_i),
    .new_valid_i (new_valid_i),
    .new_req_i   (new_req_i),
    .new_accept_i(new_accept_o),
    .trk_view_i  (trk_view),
    .entry_view_i(entry_view),
    .decide_i    (decide),
    .dreq_i      (dreq),
    .bout_i      (bout_o),
    .wb_i        (wb_o),
    .wb_done_i   (wb_done_i),
    .fill_beat_i (fill_beat_i),
    .events_i    (events_o)
);
