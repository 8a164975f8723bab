// ============================================================================
// dispatch_bind.sv
// Job properties bound into every launch unit
// ============================================================================
bind sau_dispatch_launch sau_dispatch_props #(
    .Cfg     (Cfg),
    .AccIndex(AccIndex)
) u_dispatch_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .time_key_i       (time_key_i),
    .fault_i          (fault_i),
    .src_reset_i      (src_reset_i),
    .acc_reset_i      (acc_reset_i),
    .grace_i          (grace_i),
    .probe_i          (probe_i),
    .exec_i           (exec_i),
    .slot_gen_i       (slot_gen_i),
    .exec_removed_i   (exec_removed_o),
    .free_i           (free_o),
    .acc_start_valid_i(acc_start_valid_o),
    .acc_start_ready_i(acc_start_ready_i),
    .offer_i          (offer_q),
    .start_i          (start),
    .load_i           (load),
    .load_slot_i      (load_slot),
    .drop_i           (drop),
    .drop_slot_i      (drop_slot),
    .fault_end_i      (fault_end),
    .done_end_i       (done_end),
    .done_index_i     (done_index),
    .running_i        (running_q),
    .read_index_i     (read_index_q),
    .read_gen_i       (read_gen_q),
    .job_i            (u_queue.job_q),
    .valid_i          (u_queue.valid_q),
    .due_i            (u_queue.due_q),
    .killed_i         (u_queue.killed_q),
    .behind_i         (u_queue.behind_q),
    .named_i          (u_queue.named_q),
    .offered_i        (u_queue.offered_q),
    .level_i          (u_queue.level_q)
);
