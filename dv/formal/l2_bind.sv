// ============================================================================
// l2_bind.sv
// Bank properties bound into every L2 bank
// ============================================================================
bind sau_l2_bank sau_l2_bank_props #(
`ifdef FORMAL
    .EpochBits   (1),
    .FillBound   (8),
    .InvBound    (2),
    .ReadmitBound(28),
`endif
    .Cfg         (Cfg),
    .Bank        (Bank)
) u_bank_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .new_valid_i     (new_valid_i),
    .new_req_i       (new_req_i),
    .new_accept_i    (new_accept_o),
    .bout_i          (bout_o),
    .done_i          (done_o),
    .inv_i           (inv_o),
    .inv_grant_i     (inv_grant_i),
    .inv_ack_i       (inv_ack_i),
    .fill_req_i      (fill_req_o),
    .fill_req_ready_i(fill_req_ready_i),
    .fill_beat_i     (fill_beat_i),
    .wb_i            (wb_o),
    .wb_done_i       (wb_done_i),
    .walk_ready_i    (walk_ready_o),
    .trk_view_i      (trk_view),
    .entry_view_i    (entry_view),
    .fill_offer_i    (fill_offer),
    .fill_take_i     (fill_take),
    .readmit_i       (readmit),
    .readmit_take_i  (readmit_take),
    .dreq_i          (dreq)
);
