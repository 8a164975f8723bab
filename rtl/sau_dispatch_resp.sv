// ============================================================================
// sau_dispatch_resp.sv
// Job dispatcher responses, end messages and response channel
// ============================================================================
module sau_dispatch_resp
  import sau_dispatch_pkg::*;
#(
  parameter sau_dispatch_cfg_t Cfg   = DispatchFullCfg,
  parameter type               rsp_t = sau_dispatch_rsp_t,

  localparam int unsigned NumSrc = Cfg.num_src,
  localparam int unsigned NumAcc = Cfg.num_acc,
  localparam int unsigned Jobs   = Cfg.jobs_per_acc,
  localparam int unsigned Depth  = Cfg.rsp_fifo_depth,
  localparam int unsigned LevelW = $clog2(Depth + 1)
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Shared state
  input logic [NumSrc-1:0] src_reset_i,

  // Responses from the ingress
  input  sau_dispatch_rsp_wr_t              rsp_wr_i,
  output logic                 [LevelW-1:0] fifo_level_o,

  // Ends from the launch units
  input sau_dispatch_end_one_t            end_done_i [NumAcc],
  input sau_dispatch_end_one_t            end_drop_i [NumAcc],
  input logic                  [Jobs-1:0] end_reset_i[NumAcc],
  input logic                  [Jobs-1:0] end_fault_i[NumAcc],

  // Job slots
  input  logic [ LateW-1:0]           slot_late_i[NumAcc][Jobs],
  input  logic [  GenW-1:0]           slot_gen_i [NumAcc][Jobs],
  input  logic [  SrcW-1:0]           slot_src_i [NumAcc][Jobs],
  input  logic [  TagW-1:0]           slot_tag_i [NumAcc][Jobs],
  output logic [NumAcc-1:0][Jobs-1:0] free_o,

  // Response channel
  output logic rsp_valid_o,
  input  logic rsp_ready_i,
  output rsp_t rsp_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NumSlots = NumAcc * Jobs;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned SrcSpan = 1 << SrcW;

  localparam logic [PtrW-1:0] LastEntry = PtrW'(Depth - 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  if (Jobs > (1 << SlotW)) begin : g_bad_jobs
    $error("sau_dispatch_resp: jobs_per_acc exceeds the handle's slot field");
  end

  if (NumAcc > (1 << AccW)) begin : g_bad_acc
    $error("sau_dispatch_resp: num_acc exceeds the handle's accelerator field");
  end

  if (NumSrc > SrcSpan) begin : g_bad_src
    $error("sau_dispatch_resp: num_src exceeds the source field");
  end

  if ($bits(rsp_t) != $bits(sau_dispatch_rsp_t)) begin : g_bad_rsp_t
    $error("sau_dispatch_resp: rsp_t differs in width from the response");
  end

  // ==========================================================================
  // Local types and helpers
  // ==========================================================================
  typedef struct packed {
    logic [SrcW-1:0]      source;
    logic [TagW-1:0]      tag;
    sau_dispatch_status_e status;
    sau_dispatch_handle_t handle;
    logic [DataW-1:0]     data;
  } response_t;

  // The lateness is kept as read from the slot and zeroed on the way to the
  // channel, which keeps the gate off the pick path.
  typedef struct packed {
    logic [SrcW-1:0]      source;
    logic [TagW-1:0]      tag;
    sau_dispatch_status_e status;
    sau_dispatch_handle_t handle;
    logic [LateW-1:0]     late;
    logic [CodeW-1:0]     code;
  } message_t;

  function automatic logic [PtrW-1:0] next_entry(logic [PtrW-1:0] entry);
    return (entry == LastEntry) ? '0 : entry + PtrW'(1);
  endfunction

  // Bit i is set when any bit below i is set
  function automatic logic [NumSlots-1:0] any_below(logic [NumSlots-1:0] bits);
    logic [NumSlots-1:0] below;
    below = bits << 1;
    for (int unsigned shift = 1; shift < NumSlots; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return below;
  endfunction

  function automatic logic has_lateness(sau_dispatch_status_e status);
    return (status == ST_OK) || (status == ST_JOB_ERROR) || (status == ST_ACCEL_RESET);
  endfunction

  function automatic rsp_t request_rsp(response_t entry);
    sau_dispatch_rsp_t rsp;
    rsp.kind   = RSP_REQ;
    rsp.source = entry.source;
    rsp.tag    = entry.tag;
    rsp.status = entry.status;
    rsp.handle = entry.handle;
    rsp.data   = entry.data;
    return rsp_t'(rsp);
  endfunction

  function automatic rsp_t end_rsp(message_t message);
    sau_dispatch_rsp_t rsp;
    rsp.kind                    = RSP_END;
    rsp.source                  = message.source;
    rsp.tag                     = message.tag;
    rsp.status                  = message.status;
    rsp.handle                  = message.handle;
    rsp.data                    = '0;
    rsp.data[EndLateLsb+:LateW] = has_lateness(message.status) ? message.late : '0;
    rsp.data[EndCodeLsb+:CodeW] = message.code;
    return rsp_t'(rsp);
  endfunction

  // ==========================================================================
  // Source resets
  // ==========================================================================
  // Padded to every source number, so a lookup never leaves the vector in a
  // build with fewer sources.
  logic [SrcSpan-1:0] src_reset;

  assign src_reset = SrcSpan'(src_reset_i);

  // ==========================================================================
  // Channel state
  // ==========================================================================
  sau_dispatch_kind_e kind_q;
  sau_dispatch_kind_e last_kind_q;
  logic               out_valid_q;
  rsp_t               out_rsp_q;

  logic               rsp_taken;
  logic               rsp_held;
  logic               head_presented;
  logic               msg_presented;

  assign rsp_taken      = out_valid_q && rsp_ready_i;
  assign rsp_held       = out_valid_q && !rsp_ready_i;
  assign head_presented = out_valid_q && (kind_q == RSP_REQ);
  assign msg_presented  = out_valid_q && (kind_q == RSP_END);

  // ==========================================================================
  // Ends and job slots
  // ==========================================================================
  logic     [NumSlots-1:0] slot_reset;
  logic     [NumSlots-1:0] end_valid;
  logic     [NumSlots-1:0] pending_q;
  logic     [NumSlots-1:0] pending_d;
  message_t                slot_message[NumSlots];

  for (genvar a = 0; a < NumAcc; a++) begin : g_acc
    for (genvar s = 0; s < Jobs; s++) begin : g_slot
      localparam int unsigned Index = a * Jobs + s;

      logic                             done_hit;
      logic                             drop_hit;
      sau_dispatch_status_e             status_d;
      logic                 [CodeW-1:0] code_d;
      sau_dispatch_status_e             status_q;
      logic                 [CodeW-1:0] code_q;

      assign done_hit = end_done_i[a].one_valid && (end_done_i[a].one_slot == SlotW'(s));
      assign drop_hit = end_drop_i[a].one_valid && (end_drop_i[a].one_slot == SlotW'(s));

      assign end_valid[Index] = done_hit || drop_hit || end_reset_i[a][s] || end_fault_i[a][s];
      assign slot_reset[Index] = src_reset[slot_src_i[a][s]];

      always_comb begin
        if (done_hit) begin
          status_d = end_done_i[a].one_status;
          code_d   = end_done_i[a].one_code;
        end else if (drop_hit) begin
          status_d = end_drop_i[a].one_status;
          code_d   = '0;
        end else if (end_reset_i[a][s]) begin
          status_d = ST_ACCEL_RESET;
          code_d   = '0;
        end else begin
          status_d = ST_TIME_FAULT;
          code_d   = '0;
        end
      end

      // Read only while the pending bit or the message register holds the
      // slot, so not reset
      always_ff @(posedge clk_i) begin
        if (end_valid[Index]) begin
          status_q <= status_d;
          code_q   <= code_d;
        end
      end

      always_comb begin
        slot_message[Index].source      = slot_src_i[a][s];
        slot_message[Index].tag         = slot_tag_i[a][s];
        slot_message[Index].status      = status_q;
        slot_message[Index].handle.acc  = AccW'(a);
        slot_message[Index].handle.slot = SlotW'(s);
        slot_message[Index].handle.gen  = slot_gen_i[a][s];
        slot_message[Index].late        = slot_late_i[a][s];
        slot_message[Index].code        = code_q;
      end
    end
  end

  // ==========================================================================
  // Message pick
  // ==========================================================================
  // Round robin over the pending slots that no source reset discards in this
  // cycle, from the slot after the one loaded last. The mask holds the slots
  // above that one, all of them after the reset.
  logic     [NumSlots-1:0] candidate;
  logic     [NumSlots-1:0] masked;
  logic     [NumSlots-1:0] pick;
  logic                    found;
  logic     [NumSlots-1:0] rr_mask_q;
  message_t                picked;

  assign candidate = pending_q & ~slot_reset;
  assign masked    = candidate & rr_mask_q;
  assign found     = |candidate;

  always_comb begin
    if (|masked) begin
      pick = masked & ~any_below(masked);
    end else begin
      pick = candidate & ~any_below(candidate);
    end
  end

  always_comb begin
    picked = '0;
    for (int unsigned i = 0; i < NumSlots; i++) begin
      picked = picked | ({$bits(message_t) {pick[i]}} & slot_message[i]);
    end
  end

  // ==========================================================================
  // Message register
  // ==========================================================================
  logic     msg_full_q;
  message_t msg_q;
  logic     msg_reset;
  logic     msg_taken;
  logic     msg_discard;
  logic     msg_release;
  logic     msg_open;
  logic     msg_load;
  logic     msg_full_d;
  message_t msg_next;

  assign msg_reset   = src_reset[msg_q.source];
  assign msg_taken   = msg_presented && rsp_ready_i;
  assign msg_discard = msg_full_q && msg_reset && !msg_presented;
  assign msg_release = msg_taken || msg_discard;
  assign msg_open    = !msg_full_q || msg_release;
  assign msg_load    = msg_open && found;
  assign msg_full_d  = msg_open ? found : msg_full_q;
  assign msg_next    = msg_load ? picked : msg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_full_q <= 1'b0;
      rr_mask_q  <= '1;
      pending_q  <= '0;
    end else begin
      msg_full_q <= msg_full_d;
      if (msg_load) begin
        rr_mask_q <= any_below(pick);
      end
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (msg_load) begin
      msg_q <= picked;
    end
  end

  // Pending bits
  // An end whose source is in reset on arrival is discarded at once, as is
  // every pending message of a source in reset.
  assign pending_d = ((pending_q & ~(pick &{NumSlots{msg_load}})) | end_valid) & ~slot_reset;

  // Slot frees
  for (genvar a = 0; a < NumAcc; a++) begin : g_free_acc
    for (genvar s = 0; s < Jobs; s++) begin : g_free_slot
      localparam int unsigned Index = a * Jobs + s;

      logic msg_slot;

      assign msg_slot = (msg_q.handle.acc == AccW'(a)) && (msg_q.handle.slot == SlotW'(s));

      assign free_o[a][s] = (slot_reset[Index] && (pending_q[Index] || end_valid[Index]))
                         || (msg_release && msg_slot);
    end
  end

  // ==========================================================================
  // Response FIFO
  // ==========================================================================
  response_t              fifo_q      [Depth];
  logic      [ Depth-1:0] discarded_q;
  logic      [ Depth-1:0] discarded_d;
  logic      [  PtrW-1:0] rd_ptr_q;
  logic      [  PtrW-1:0] wr_ptr_q;
  logic      [  PtrW-1:0] rd_ptr_d;
  logic      [LevelW-1:0] count_q;
  logic      [LevelW-1:0] count_d;
  logic                   fifo_push;
  logic                   fifo_pop;
  logic                   fifo_any_d;
  response_t              write_entry;
  response_t              head_next;

  assign fifo_push = rsp_wr_i.valid;

  // A discarded head leaves when responses have the channel, unpresented
  assign fifo_pop = (kind_q == RSP_REQ) && (count_q != '0)
                 && (discarded_q[rd_ptr_q] || (head_presented && rsp_ready_i));

  assign rd_ptr_d = fifo_pop ? next_entry(rd_ptr_q) : rd_ptr_q;
  assign count_d = count_q + LevelW'(fifo_push) - LevelW'(fifo_pop);
  assign fifo_any_d = count_d != '0;

  always_comb begin
    write_entry.source = rsp_wr_i.source;
    write_entry.tag    = rsp_wr_i.tag;
    write_entry.status = rsp_wr_i.status;
    write_entry.handle = rsp_wr_i.handle;
    write_entry.data   = rsp_wr_i.data;
  end

  // Discard marks
  // Every entry of a source in reset is marked, except a presented head.
  // Free entries are marked as well and cleared when written.
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (fifo_push && (wr_ptr_q == PtrW'(entry))) begin
        discarded_d[entry] = 1'b0;
      end else begin
        discarded_d[entry] = discarded_q[entry]
                          || (src_reset[fifo_q[entry].source]
                           && !(head_presented && (rd_ptr_q == PtrW'(entry))));
      end
    end
  end

  // Head of the next cycle, which is the entry written now when the FIFO
  // drains in this cycle
  assign head_next = (fifo_push && (wr_ptr_q == rd_ptr_d)) ? write_entry : fifo_q[rd_ptr_d];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q    <= '0;
      wr_ptr_q    <= '0;
      count_q     <= '0;
      discarded_q <= '0;
    end else begin
      if (fifo_pop) begin
        rd_ptr_q <= rd_ptr_d;
      end
      if (fifo_push) begin
        wr_ptr_q <= next_entry(wr_ptr_q);
      end
      count_q     <= count_d;
      discarded_q <= discarded_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_push) begin
      fifo_q[wr_ptr_q] <= write_entry;
    end
  end

  assign fifo_level_o = count_q;

  // ==========================================================================
  // Channel
  // ==========================================================================
  // The kind of the next cycle is chosen from the FIFO and message register
  // as they will stand, and the output register loads that kind's transfer,
  // so both outputs leave flops.
  sau_dispatch_kind_e last_kind_d;
  sau_dispatch_kind_e kind_d;
  logic               out_valid_d;
  rsp_t               out_rsp_d;

  assign last_kind_d = rsp_taken ? kind_q : last_kind_q;

  always_comb begin
    if (rsp_held) begin
      kind_d = kind_q;
    end else if (fifo_any_d && msg_full_d) begin
      kind_d = (last_kind_d == RSP_END) ? RSP_REQ : RSP_END;
    end else if (fifo_any_d) begin
      kind_d = RSP_REQ;
    end else if (msg_full_d) begin
      kind_d = RSP_END;
    end else begin
      kind_d = kind_q;
    end
  end

  always_comb begin
    if (kind_d == RSP_END) begin
      out_valid_d = msg_full_d;
      out_rsp_d   = end_rsp(msg_next);
    end else begin
      out_valid_d = fifo_any_d && !discarded_d[rd_ptr_d];
      out_rsp_d   = request_rsp(head_next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q      <= RSP_REQ;
      last_kind_q <= RSP_END;
      out_valid_q <= 1'b0;
    end else begin
      kind_q      <= kind_d;
      last_kind_q <= last_kind_d;
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rsp_held && out_valid_d) begin
      out_rsp_q <= out_rsp_d;
    end
  end

  assign rsp_valid_o = out_valid_q;
  assign rsp_o       = out_rsp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [NumSlots-1:0] msg_held;
  logic [NumSlots-1:0] end_twice;
  logic [NumSlots-1:0] end_on_pending;
  logic [  NumAcc-1:0] end_out_of_range;
  logic [  NumAcc-1:0] end_bad_status;
  logic                valid_expected;
  rsp_t                rsp_expected;

  for (genvar a = 0; a < NumAcc; a++) begin : g_check_acc
    for (genvar s = 0; s < Jobs; s++) begin : g_check_slot
      localparam int unsigned Index = a * Jobs + s;

      assign msg_held[Index] = msg_full_q && (msg_q.handle.acc == AccW'(a))
                            && (msg_q.handle.slot == SlotW'(s));

      assign end_twice[Index] = !$onehot0(
          {
            g_acc[a].g_slot[s].done_hit,
            g_acc[a].g_slot[s].drop_hit,
            end_reset_i[a][s],
            end_fault_i[a][s]
          }
      );

      assign end_on_pending[Index] = end_valid[Index] && (pending_q[Index] || msg_held[Index]);
    end

    // Every slot number names a slot when jobs_per_acc fills the field
    if (Jobs < (1 << SlotW)) begin : g_range
      assign end_out_of_range[a] =
          (end_done_i[a].one_valid && (end_done_i[a].one_slot >= SlotW'(Jobs)))
       || (end_drop_i[a].one_valid && (end_drop_i[a].one_slot >= SlotW'(Jobs)));
    end else begin : g_full_range
      assign end_out_of_range[a] = 1'b0;
    end

    assign end_bad_status[a] =
        (end_done_i[a].one_valid
         && (end_done_i[a].one_status != ((end_done_i[a].one_code == '0) ? ST_OK : ST_JOB_ERROR)))
     || (end_drop_i[a].one_valid
         && ((end_drop_i[a].one_status != ST_DROPPED) || (end_drop_i[a].one_code != '0)));
  end

  // Transfer the output register should be showing
  assign valid_expected = (kind_q == RSP_END) ? msg_full_q
                                              : ((count_q != '0) && !discarded_q[rd_ptr_q]);
  assign rsp_expected = (kind_q == RSP_END) ? end_rsp(msg_q) : request_rsp(fifo_q[rd_ptr_q]);

  // verilog_format: off
  a_fifo_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push |-> count_q != FullLevel)
  else $error("response written into a full FIFO");

  a_fifo_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop |-> count_q != '0)
  else $error("response FIFO read while empty");

  a_fifo_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullLevel)
  else $error("response FIFO level %0d above its depth", count_q);

  a_rsp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_held |=> rsp_valid_o && $stable(rsp_o))
  else $error("presented transfer changed or dropped before it was taken");

  a_rsp_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o == valid_expected)
  else $error("channel valid differs from the FIFO head and message register");

  a_rsp_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> rsp_o == rsp_expected)
  else $error("presented transfer differs from the FIFO head or message register");

  a_write_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_wr_i.valid |-> !src_reset[rsp_wr_i.source])
  else $error("response written for source %0d in reset", rsp_wr_i.source);

  a_end_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_on_pending == '0)
  else $error("end for a slot whose message is still pending: %h", end_on_pending);

  a_end_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_twice == '0)
  else $error("two ends for one slot in one cycle: %h", end_twice);

  a_end_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_out_of_range == '0)
  else $error("end for a slot beyond jobs_per_acc: %h", end_out_of_range);

  a_end_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_bad_status == '0)
  else $error("end status does not match its kind or code: %h", end_bad_status);

  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick) && (found == (pick != '0)))
  else $error("message pick is not one-hot");

  a_msg_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_q & msg_held) == '0)
  else $error("slot both pending and in the message register");
  // verilog_format: on
`endif

endmodule
