// ============================================================================
// sau_lock_bind.sv
// Lock properties bound into every lock bank
// ============================================================================
bind sau_lock_bank sau_lock_props #(
  .Cfg   (Cfg),
  .BankId(BankId)
) u_lock_props (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .evt_i         (evt_i),
  .busy_i        (busy_o),
  .in_reset_i    (in_reset_i),
  .grant_i       (grant_o),
  .bcast_i       (bcast_o),
  .rel_push_i    (rel_push_o),
  .wait_entry_i  (wait_entry_i),
  .cancel_rec_i  (cancel_rec_i),
  .wait_set_i    (wait_set_o),
  .wait_cancel_i (wait_cancel_o),
  .lookup_i      (lookup_o),
  .lock_table_i  (lock_table_o),
  .rsp_next_i    (rsp_d),
  .cmd_rsp_next_i(cmd_rsp_d),
  .exec_i        (evt_q),
  .exec_sel_i    (exec_sel),
  .req_sel_i     (req_sel),
  .loop_active_i (loop_active_q),
  .loop_lock_i   (loop_lock_q),
  .loop_cand_i   (loop_cand_q),
  .loop_next_i   (loop_next_q),
  .loop_sel_i    (loop_sel_q)
);
