// ============================================================================
// sau_dispatch_launch.sv
// Accelerator lane: queue, job words, offer, running jobs
// ============================================================================
module sau_dispatch_launch
  import sau_dispatch_pkg::*;
#(
  parameter sau_dispatch_cfg_t Cfg      = DispatchFullCfg,
  parameter int unsigned       AccIndex = 0,
  parameter type               start_t  = sau_dispatch_start_t,
  parameter type               done_t   = sau_dispatch_done_t,

  localparam int unsigned Jobs   = Cfg.jobs_per_acc,
  localparam int unsigned NumSrc = Cfg.num_src,
  localparam int unsigned LevelW = SlotW + 1
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Shared state
  input logic [  KeyW-1:0] time_key_i,
  input logic              fault_i,
  input logic [NumSrc-1:0] src_reset_i,
  input logic              acc_reset_i,
  input logic [LimitW-1:0] grace_i,
  input logic [LimitW-1:0] late_limit_i,

  // Ingress
  input  sau_dispatch_probe_t                probe_i,
  input  sau_dispatch_exec_t                 exec_i,
  input  sau_dispatch_word_wr_t              word_wr_i,
  input  logic                  [  GenW-1:0] slot_gen_i    [Jobs],
  input  logic                  [  SrcW-1:0] slot_src_i    [Jobs],
  output logic                               exec_removed_o,
  output logic                  [  Jobs-1:0] free_o,
  output logic                  [LevelW-1:0] level_o,

  // Accelerator
  output logic   acc_start_valid_o,
  input  logic   acc_start_ready_i,
  output start_t acc_start_o,
  input  logic   acc_done_valid_i,
  input  done_t  acc_done_i,

  // Ends
  output sau_dispatch_end_one_t             end_done_o,
  output sau_dispatch_end_one_t             end_drop_o,
  output logic                  [ Jobs-1:0] end_reset_o,
  output logic                  [ Jobs-1:0] end_fault_o,
  output logic                  [LateW-1:0] slot_late_o[Jobs],

  // Monitor
  output sau_dispatch_mon_t mon_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned IndexW = (Jobs > 1) ? $clog2(Jobs) : 1;
  localparam int unsigned OfferDelay = 2;
  localparam int unsigned ReadPorts = 2;

  localparam logic [AccW-1:0] AccId = AccW'(AccIndex);

  if (Jobs > (1 << SlotW)) begin : g_bad_jobs
    $error("sau_dispatch_launch: jobs_per_acc exceeds the handle's slot field");
  end

  if (AccIndex >= Cfg.num_acc) begin : g_bad_index
    $error("sau_dispatch_launch: AccIndex beyond num_acc");
  end

  if ($bits(start_t) != $bits(sau_dispatch_start_t)) begin : g_bad_start_t
    $error("sau_dispatch_launch: start_t differs in width from the offer");
  end

  if ($bits(done_t) != $bits(sau_dispatch_done_t)) begin : g_bad_done_t
    $error("sau_dispatch_launch: done_t differs in width from the done");
  end

  // ==========================================================================
  // Job queue
  // ==========================================================================
  logic             start;
  logic             load;
  logic [SlotW-1:0] load_slot;
  logic             offered;
  logic [SlotW-1:0] head_slot;
  logic [WaitW-1:0] head_wait;
  logic [SlotW-1:0] next_slot   [ReadPorts];
  logic             drop;
  logic [SlotW-1:0] drop_slot;
  logic [LateW-1:0] drop_late;
  logic [ SrcW-1:0] drop_source;
  logic [ Jobs-1:0] fault_end;

  sau_dispatch_queue #(
    .Cfg(Cfg)
  ) u_queue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .time_key_i    (time_key_i),
    .fault_i       (fault_i),
    .src_reset_i   (src_reset_i),
    .acc_reset_i   (acc_reset_i),
    .grace_i       (grace_i),
    .probe_i       (probe_i),
    .exec_i        (exec_i),
    .start_i       (start),
    .exec_removed_o(exec_removed_o),
    .load_o        (load),
    .load_slot_o   (load_slot),
    .offered_o     (offered),
    .head_slot_o   (head_slot),
    .head_wait_o   (head_wait),
    .next_slot_o   (next_slot),
    .drop_o        (drop),
    .drop_slot_o   (drop_slot),
    .drop_late_o   (drop_late),
    .drop_source_o (drop_source),
    .fault_end_o   (fault_end),
    .free_o        (free_o),
    .level_o       (level_o)
  );

  // ==========================================================================
  // Job words
  // ==========================================================================
  // Two copies, one per queue position, so the offer can load either the
  // head or the job behind it without waiting on a read. A live slot keeps
  // its generation, so it is read with the word.
  logic              word_write;
  logic [IndexW-1:0] word_write_index;
  logic [IndexW-1:0] read_index       [ReadPorts];
  logic [IndexW-1:0] read_index_q     [ReadPorts];
  logic [ WordW-1:0] read_word        [ReadPorts];
  logic [  GenW-1:0] read_gen_q       [ReadPorts];

  assign word_write       = word_wr_i.valid && (word_wr_i.acc == AccId);
  assign word_write_index = IndexW'(word_wr_i.slot);

  for (genvar port = 0; port < ReadPorts; port++) begin : g_word_ram
    assign read_index[port] = IndexW'(next_slot[port]);

    sau_ram_1r1w #(
      .Depth(Jobs),
      .Width(WordW)
    ) u_word_ram (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(read_index[port]),
      .rd_data_o(read_word[port]),
      .wr_en_i  (word_write),
      .wr_addr_i(word_write_index),
      .wr_data_i(word_wr_i.word)
    );

    // Slot and generation of the word, valid with the read data
    always_ff @(posedge clk_i) begin
      read_index_q[port] <= read_index[port];
      read_gen_q[port]   <= slot_gen_i[read_index[port]];
    end
  end

  // Slot numbers above the index width are zero in a smaller build
  if (IndexW < SlotW) begin : g_index_unused
    logic unused_index_high;

    assign unused_index_high = ^{
      word_wr_i.slot[SlotW-1:IndexW],
      next_slot[0][SlotW-1:IndexW],
      next_slot[1][SlotW-1:IndexW]
    };
  end

  // ==========================================================================
  // Offer register
  // ==========================================================================
  // Both queue positions are prepared a cycle ahead, so the late load slot
  // of the queue only selects one of them. The queue owns the offered flag,
  // and the register holds data only.
  sau_dispatch_start_t              candidate      [ReadPorts];
  logic                [IndexW-1:0] load_index;
  logic                             load_from_head;
  sau_dispatch_start_t              offer_q;
  logic                [IndexW-1:0] offer_index;

  for (genvar port = 0; port < ReadPorts; port++) begin : g_candidate
    assign candidate[port].handle.acc  = AccId;
    assign candidate[port].handle.slot = SlotW'(read_index_q[port]);
    assign candidate[port].handle.gen  = read_gen_q[port];
    assign candidate[port].word        = read_word[port];
  end

  assign load_index     = IndexW'(load_slot);
  assign load_from_head = load_index == read_index_q[0];

  always_ff @(posedge clk_i) begin
    if (load) begin
      offer_q <= load_from_head ? candidate[0] : candidate[1];
    end
  end

  assign offer_index       = IndexW'(offer_q.handle.slot);
  assign acc_start_valid_o = offered && !acc_reset_i;
  assign acc_start_o       = start_t'(offer_q);

  // ==========================================================================
  // Start
  // ==========================================================================
  logic [WaitW-1:0] start_wait;
  logic [LateW-1:0] start_late;
  logic             start_is_late;

  assign start = acc_start_valid_o && acc_start_ready_i;

  // The head's wait counts from its due cycle, and the earliest start is
  // two cycles later.
  assign start_wait    = (head_wait > WaitW'(OfferDelay)) ? head_wait - WaitW'(OfferDelay) : '0;
  assign start_late    = saturate_late(start_wait);
  assign start_is_late = start_late > late_limit_i;

  // Lateness of each started job, read with its end message
  logic [LateW-1:0] slot_late_q[Jobs];

  always_ff @(posedge clk_i) begin
    if (start) begin
      slot_late_q[offer_index] <= start_late;
    end
  end

  assign slot_late_o = slot_late_q;

  // ==========================================================================
  // Done
  // ==========================================================================
  sau_dispatch_done_t              done;
  logic               [IndexW-1:0] done_index;
  logic                            done_slot_range;
  logic                            done_match;
  logic                            done_end;
  logic                            stray;
  logic               [  Jobs-1:0] running_q;

  assign done       = sau_dispatch_done_t'(acc_done_i);
  assign done_index = IndexW'(done.handle.slot);

  if (Jobs < (1 << SlotW)) begin : g_done_range
    assign done_slot_range = done.handle.slot < SlotW'(Jobs);
  end else begin : g_done_full
    assign done_slot_range = 1'b1;
  end

  assign done_match = (done.handle.acc == AccId)
      && done_slot_range
      && running_q[done_index]
      && (done.handle.gen == slot_gen_i[done_index]);

  assign done_end = acc_done_valid_i && !acc_reset_i && done_match;
  assign stray = acc_done_valid_i && !acc_reset_i && !done_match;

  // ==========================================================================
  // Running jobs
  // ==========================================================================
  logic [Jobs-1:0] running_d;

  // An accelerator reset ends every running job and blocks starts.
  always_comb begin
    running_d = running_q;
    if (start) begin
      running_d[offer_index] = 1'b1;
    end
    if (done_end) begin
      running_d[done_index] = 1'b0;
    end
    if (acc_reset_i) begin
      running_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
    end else begin
      running_q <= running_d;
    end
  end

  // ==========================================================================
  // Ends
  // ==========================================================================
  logic                              done_valid_q;
  logic                 [ SlotW-1:0] done_slot_q;
  sau_dispatch_status_e              done_status_q;
  logic                 [ CodeW-1:0] done_code_q;
  logic                              drop_valid_q;
  logic                 [ SlotW-1:0] drop_slot_q;
  logic                 [  Jobs-1:0] end_reset_q;
  logic                 [  Jobs-1:0] end_fault_q;
  logic                 [LevelW-1:0] reset_ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q  <= 1'b0;
      drop_valid_q  <= 1'b0;
      end_reset_q   <= '0;
      end_fault_q   <= '0;
      reset_ended_q <= '0;
    end else begin
      done_valid_q  <= done_end;
      drop_valid_q  <= drop;
      end_reset_q   <= acc_reset_i ? running_q : '0;
      end_fault_q   <= fault_end;
      reset_ended_q <= acc_reset_i ? LevelW'($countones(running_q)) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_end) begin
      done_slot_q   <= done.handle.slot;
      done_status_q <= (done.code == '0) ? ST_OK : ST_JOB_ERROR;
      done_code_q   <= done.code;
    end
    if (drop) begin
      drop_slot_q <= drop_slot;
    end
  end

  always_comb begin
    end_done_o.one_valid  = done_valid_q;
    end_done_o.one_slot   = done_slot_q;
    end_done_o.one_status = done_status_q;
    end_done_o.one_code   = done_code_q;

    end_drop_o.one_valid  = drop_valid_q;
    end_drop_o.one_slot   = drop_slot_q;
    end_drop_o.one_status = ST_DROPPED;
    end_drop_o.one_code   = '0;
  end

  assign end_reset_o = end_reset_q;
  assign end_fault_o = end_fault_q;

  // ==========================================================================
  // Monitor
  // ==========================================================================
  logic                             started_q;
  logic                             late_q;
  logic                 [LateW-1:0] late_value_q;
  sau_dispatch_handle_t             start_handle_q;
  logic                 [ SrcW-1:0] start_source_q;
  logic                             dropped_q;
  logic                 [LateW-1:0] drop_late_q;
  sau_dispatch_handle_t             drop_handle_q;
  logic                 [ SrcW-1:0] drop_source_q;
  logic                             stray_q;
  sau_dispatch_handle_t             stray_handle_q;
  logic                 [CodeW-1:0] stray_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      late_q    <= 1'b0;
      dropped_q <= 1'b0;
      stray_q   <= 1'b0;
    end else begin
      started_q <= start;
      late_q    <= start && start_is_late;
      dropped_q <= drop;
      stray_q   <= stray;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      late_value_q   <= start_late;
      start_handle_q <= offer_q.handle;
      start_source_q <= slot_src_i[offer_index];
    end
    if (drop) begin
      drop_late_q        <= drop_late;
      drop_handle_q.acc  <= AccId;
      drop_handle_q.slot <= drop_slot;
      drop_handle_q.gen  <= slot_gen_i[IndexW'(drop_slot)];
      drop_source_q      <= drop_source;
    end
    if (stray) begin
      stray_handle_q <= done.handle;
      stray_code_q   <= done.code;
    end
  end

  always_comb begin
    mon_o                 = '0;
    mon_o.started         = started_q;
    mon_o.late            = late_q;
    mon_o.late_value      = late_value_q;
    mon_o.start_handle    = start_handle_q;
    mon_o.start_source    = start_source_q;
    mon_o.dropped         = dropped_q;
    mon_o.drop_late_value = drop_late_q;
    mon_o.drop_handle     = drop_handle_q;
    mon_o.drop_source     = drop_source_q;
    mon_o.reset_ended     = reset_ended_q;
    mon_o.stray           = stray_q;
    mon_o.stray_handle    = stray_handle_q;
    mon_o.stray_code      = stray_code_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Offer held by this unit: loaded with the queue, emptied by a start or a
  // reset
  logic offer_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_held_q <= 1'b0;
    end else if (load) begin
      offer_held_q <= 1'b1;
    end else if (start || acc_reset_i) begin
      offer_held_q <= 1'b0;
    end
  end

  a_offer_kept :
  assert property (acc_start_valid_o && !acc_start_ready_i |=> acc_start_valid_o || acc_reset_i)
  else $error("offer fell before it was taken");

  a_offer_stable :
  assert property (acc_start_valid_o && !acc_start_ready_i |=> $stable(acc_start_o))
  else $error("offer changed before it was taken");

  a_no_load_in_reset :
  assert property (acc_reset_i |-> !load)
  else $error("offer loaded while the accelerator is in reset");

  a_offer_emptied_by_reset :
  assert property (acc_reset_i |=> !offered)
  else $error("offer still held in the cycle after an accelerator reset");

  a_load_not_running :
  assert property (load |-> !running_q[load_index])
  else $error("running slot %0d loaded into the offer", load_slot);

  a_load_read_slot :
  assert property (load |-> load_from_head || (load_index == read_index_q[1]))
  else $error("offer of slot %0d loaded without its job word", load_slot);

  a_load_gen :
  assert property (load |-> (load_from_head ? read_gen_q[0] : read_gen_q[1]) == slot_gen_i[load_index])
  else $error("generation of slot %0d changed between its read and the offer load", load_slot);

  a_end_done_reset :
  assert property (end_done_o.one_valid |-> !end_reset_o[IndexW'(end_done_o.one_slot)])
  else $error("done and accelerator reset end slot %0d together", end_done_o.one_slot);

  a_offered_flag :
  assert property (offered == offer_held_q)
  else $error("queue offered flag disagrees with the offer register");

  a_start_offered :
  assert property (start |-> offer_held_q
                   && (offer_q.handle.slot == head_slot)
                   && (offer_q.handle.gen == slot_gen_i[offer_index])
                   && !running_q[offer_index])
  else $error("start of slot %0d that was not offered at the head", offer_q.handle.slot);

  a_start_after_offer_delay :
  assert property (start |-> head_wait >= WaitW'(OfferDelay))
  else $error("start less than two cycles after the due cycle");

  if (Jobs < (1 << SlotW)) begin : g_slot_range
    a_word_write_range :
    assert property (word_write |-> word_wr_i.slot < SlotW'(Jobs))
    else $error("job word write to slot %0d beyond jobs_per_acc", word_wr_i.slot);

    a_load_slot_range :
    assert property (load |-> load_slot < SlotW'(Jobs))
    else $error("offer load of slot %0d beyond jobs_per_acc", load_slot);
  end

  a_drop_not_running :
  assert property (drop |-> !running_q[IndexW'(drop_slot)])
  else $error("running slot %0d dropped", drop_slot);

  a_fault_not_running :
  assert property ((fault_end & running_q) == '0)
  else $error("running slots ended by a time fault: %h", fault_end & running_q);

  a_free_not_running :
  assert property ((free_o & running_q) == '0)
  else $error("running slots freed by a kill: %h", free_o & running_q);
`endif

endmodule
