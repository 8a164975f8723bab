// ============================================================================
// sau_fabric_if.sv
// Fabric channels onto the core's virtual ports
// ============================================================================
module sau_fabric_if
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg       = SauFabricCfg,
  parameter type      req_t     = sau_req_t,
  parameter type      rsp_t     = sau_rsp_t,
  parameter type      fab_req_t = sau_fab_req_t,
  parameter type      fab_rsp_t = sau_fab_rsp_t,

  localparam int unsigned NumReq   = Cfg.num_req,
  localparam int unsigned NumBanks = Cfg.num_lock_banks
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input logic [NumReq-1:0] req_rst_ni,

  // Request channel
  input  logic     fab_req_valid_i,
  output logic     fab_req_ready_o,
  input  fab_req_t fab_req_i,

  // Response channel
  output logic     fab_rsp_valid_o,
  input  logic     fab_rsp_ready_i,
  output fab_rsp_t fab_rsp_o,

  // Virtual ports
  output logic [NumReq-1:0] port_valid_o,
  input  logic [NumReq-1:0] port_ready_i,
  output req_t [NumReq-1:0] port_req_o,
  input  logic [NumReq-1:0] port_rsp_valid_i,
  input  rsp_t [NumReq-1:0] port_rsp_i,

  // Serving advances
  input  sau_grant_t [NumBanks-1:0] grant_i,
  output logic       [NumBanks-1:0] advance_hold_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned Depth = Cfg.fabric_table_depth;
  localparam int unsigned EntryW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned NumCand = Depth + NumBanks;
  localparam int unsigned FabRspW = $bits(fab_rsp_t);
  localparam int unsigned PickW = 8;
  localparam int unsigned PickGroups = (NumCand + PickW - 1) / PickW;
  localparam int unsigned PickPadW = PickGroups * PickW;
  localparam int unsigned SourceSpace = 1 << SourceW;

  typedef struct packed {
    logic                any;
    logic [PickPadW-1:0] first;
    logic [PickPadW-1:0] after;
  } pick_t;

  typedef enum logic [1:0] {
    ENT_FREE   = 2'd0,
    ENT_QUEUED = 2'd1,
    ENT_ISSUED = 2'd2,
    ENT_DONE   = 2'd3
  } entry_state_e;

  if (NumReq > SourceSpace) begin : g_cfg_check
    $error("num_req %0d exceeds the source field", NumReq);
  end

  // ==========================================================================
  // Source resets
  // ==========================================================================
  // Every source counts as in reset in the first cycle after the block reset,
  // as in the core, and the request channel stays closed in that cycle.
  logic [NumReq-1:0] in_reset_q;
  logic              running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= '1;
      running_q  <= 1'b0;
    end else begin
      in_reset_q <= ~req_rst_ni;
      running_q  <= 1'b1;
    end
  end

  // Sources beyond the configured count are treated as held in reset
  logic [SourceSpace-1:0] source_off;
  logic [SourceSpace-1:0] source_off_next;

  always_comb begin
    source_off      = '1;
    source_off_next = '1;
    for (int unsigned s = 0; s < NumReq; s++) begin
      source_off[s]      = in_reset_q[s];
      source_off_next[s] = !req_rst_ni[s];
    end
  end

  // ==========================================================================
  // Table storage
  // ==========================================================================
  entry_state_e [ Depth-1:0]              entry_state_q;
  logic         [ Depth-1:0][SourceW-1:0] entry_source_q;
  logic         [ Depth-1:0][ EntryW-1:0] entry_next_q;
  logic         [ Depth-1:0][   TagW-1:0] entry_tag_q;
  req_t         [ Depth-1:0]              entry_req_q;
  sau_status_e  [ Depth-1:0]              entry_status_q;

  // Reset flag of each entry's source
  // Registered per entry from the reset inputs, so the response pick and the
  // flush start from a flop instead of a 32-way select behind the source
  // field. It equals source_off of the entry's source in every cycle.
  logic         [ Depth-1:0]              entry_off_q;

  // ==========================================================================
  // Allocation
  // ==========================================================================
  logic         [ Depth-1:0]              entry_free;
  logic         [ Depth-1:0]              alloc_onehot;
  logic         [EntryW-1:0]              alloc_entry;
  logic         [ Depth-1:0]              entry_load;
  logic                                   req_accept;
  logic                                   source_on;

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      entry_free[e] = entry_state_q[e] == ENT_FREE;
    end
  end

  assign alloc_onehot = entry_free & (~entry_free + 1'b1);

  always_comb begin
    alloc_entry = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      alloc_entry |= EntryW'(e) & {EntryW{alloc_onehot[e]}};
    end
  end

  assign fab_req_ready_o = running_q && (entry_free != '0);
  assign req_accept      = fab_req_valid_i && fab_req_ready_o;

  // A request of a source in reset is taken and dropped
  assign source_on       = !source_off[fab_req_i.source];

  // Entry loads
  // Only the entry state waits for the source's reset flag. A dropped request
  // still loads the lowest free entry, which stays free, and still moves its
  // source's list, which the reset clears in the same cycle.
  assign entry_load      = {Depth{fab_req_valid_i && running_q}} & alloc_onehot;

  // ==========================================================================
  // Per-source order
  // ==========================================================================
  // Each source links its entries in arrival order, from the oldest entry
  // still waiting for its response (retire) through the oldest entry not yet
  // taken by the virtual port (issue) to the newest (tail).
  logic [NumReq-1:0]             list_valid_q;
  logic [NumReq-1:0][EntryW-1:0] retire_q;
  logic [NumReq-1:0][EntryW-1:0] tail_q;
  logic [NumReq-1:0]             issue_valid_q;
  logic [NumReq-1:0][EntryW-1:0] issue_q;

  logic [NumReq-1:0]             list_valid_d;
  logic [NumReq-1:0][EntryW-1:0] retire_d;
  logic [NumReq-1:0][EntryW-1:0] tail_d;
  logic [NumReq-1:0]             issue_valid_d;
  logic [NumReq-1:0][EntryW-1:0] issue_d;

  logic [NumReq-1:0]             accept_here;
  logic [NumReq-1:0]             take;
  logic [NumReq-1:0]             done;
  logic [NumReq-1:0][ Depth-1:0] take_hit;
  logic [NumReq-1:0][ Depth-1:0] done_hit;

  always_comb begin
    for (int unsigned s = 0; s < NumReq; s++) begin
      accept_here[s] = req_accept && (fab_req_i.source == SourceW'(s));
      take[s]        = port_valid_o[s] && port_ready_i[s];
      done[s]        = port_rsp_valid_i[s];
      take_hit[s]    = take[s] ? (Depth'(1) << issue_q[s]) : '0;
      done_hit[s]    = done[s] ? (Depth'(1) << retire_q[s]) : '0;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumReq; s++) begin
      logic issue_last;
      logic retire_last;

      issue_last       = issue_q[s] == tail_q[s];
      retire_last      = retire_q[s] == tail_q[s];

      tail_d[s]        = accept_here[s] ? alloc_entry : tail_q[s];
      list_valid_d[s]  = list_valid_q[s];
      retire_d[s]      = retire_q[s];
      issue_valid_d[s] = issue_valid_q[s];
      issue_d[s]       = issue_q[s];

      // Front leaves with its response
      if (!list_valid_q[s] || (done[s] && retire_last)) begin
        list_valid_d[s] = accept_here[s];
        retire_d[s]     = alloc_entry;
      end else if (done[s]) begin
        retire_d[s] = entry_next_q[retire_q[s]];
      end

      // Next request for the virtual port
      if (issue_valid_q[s] && take[s] && !issue_last) begin
        issue_d[s] = entry_next_q[issue_q[s]];
      end else if (!issue_valid_q[s] || take[s]) begin
        issue_valid_d[s] = accept_here[s];
        issue_d[s]       = alloc_entry;
      end

      if (in_reset_q[s]) begin
        list_valid_d[s]  = 1'b0;
        issue_valid_d[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q  <= '0;
      retire_q      <= '0;
      tail_q        <= '0;
      issue_valid_q <= '0;
      issue_q       <= '0;
    end else begin
      list_valid_q  <= list_valid_d;
      retire_q      <= retire_d;
      tail_q        <= tail_d;
      issue_valid_q <= issue_valid_d;
      issue_q       <= issue_d;
    end
  end

  // ==========================================================================
  // Virtual ports
  // ==========================================================================
  for (genvar s = 0; s < NumReq; s++) begin : g_port
    assign port_valid_o[s] = issue_valid_q[s] && !in_reset_q[s];
    assign port_req_o[s]   = entry_req_q[issue_q[s]];
  end

  // ==========================================================================
  // Waiting takes
  // ==========================================================================
  // The last take response of each source that reported a wait. A grant
  // needs a message only when the core has already delivered that response,
  // because a later response carries the grant itself.
  logic [NumReq-1:0]              wait_valid_q;
  logic [NumReq-1:0][LockIdW-1:0] wait_lock_q;
  logic [NumReq-1:0][TicketW-1:0] wait_ticket_q;

  logic [NumReq-1:0]              wait_valid_now;
  logic [NumReq-1:0][LockIdW-1:0] wait_lock_now;
  logic [NumReq-1:0][TicketW-1:0] wait_ticket_now;
  logic [NumReq-1:0]              granted_any;

  always_comb begin
    for (int unsigned s = 0; s < NumReq; s++) begin
      sau_op_e               retire_op;
      logic    [LockIdW-1:0] retire_lock;
      logic                  rsp_ok;

      retire_op          = entry_req_q[retire_q[s]].op;
      retire_lock        = entry_req_q[retire_q[s]].addr[LockIdW-1:0];
      rsp_ok             = done[s] && (port_rsp_i[s].status == ST_OK);

      wait_valid_now[s]  = wait_valid_q[s];
      wait_lock_now[s]   = wait_lock_q[s];
      wait_ticket_now[s] = wait_ticket_q[s];
      if (rsp_ok && (retire_op == OP_TAKE) && !port_rsp_i[s].data[TakeGrantedBit]) begin
        wait_valid_now[s]  = 1'b1;
        wait_lock_now[s]   = retire_lock;
        wait_ticket_now[s] = port_rsp_i[s].data[TicketW-1:0];
      end else if (rsp_ok && (retire_op == OP_CANCEL)) begin
        wait_valid_now[s] = 1'b0;
      end
    end

    granted_any = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned s = 0; s < NumReq; s++) begin
        if (grant_i[b].valid && (grant_i[b].req_id == ReqIdW'(s))) begin
          granted_any[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q  <= '0;
      wait_lock_q   <= '0;
      wait_ticket_q <= '0;
    end else begin
      wait_valid_q  <= wait_valid_now & ~granted_any & ~in_reset_q;
      wait_lock_q   <= wait_lock_now;
      wait_ticket_q <= wait_ticket_now;
    end
  end

  // ==========================================================================
  // Now-serving messages
  // ==========================================================================
  // Lock and ticket come from bank registers, so the per-source compares run
  // in parallel with the waiter lookup and only the late requester number
  // selects among them.
  logic [NumBanks-1:0][SourceSpace-1:0] grant_match;
  logic [NumBanks-1:0]                  msg_write;
  logic [NumBanks-1:0]                  msg_sent;

  logic [NumBanks-1:0]                  msg_full_q;
  logic [NumBanks-1:0][    SourceW-1:0] msg_source_q;
  logic [NumBanks-1:0][    LockIdW-1:0] msg_lock_q;
  logic [NumBanks-1:0][    TicketW-1:0] msg_ticket_q;

  always_comb begin
    grant_match = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned s = 0; s < NumReq; s++) begin
        grant_match[b][s] = wait_valid_now[s]
            && (wait_lock_now[s] == grant_i[b].lock)
            && (wait_ticket_now[s] == grant_i[b].ticket);
      end
      msg_write[b] = grant_i[b].valid && grant_match[b][grant_i[b].req_id];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_full_q   <= '0;
      msg_source_q <= '0;
      msg_lock_q   <= '0;
      msg_ticket_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (msg_write[b]) begin
          msg_full_q[b]   <= 1'b1;
          msg_source_q[b] <= SourceW'(grant_i[b].req_id);
          msg_lock_q[b]   <= grant_i[b].lock;
          msg_ticket_q[b] <= grant_i[b].ticket;
        end else if (msg_sent[b]) begin
          msg_full_q[b] <= 1'b0;
        end
      end
    end
  end

  // Advances wait while their bank's message is still queued
  assign advance_hold_o = msg_full_q;

  // ==========================================================================
  // Response channel
  // ==========================================================================
  // One rotation serves table responses and bank messages alike. A transfer
  // once presented is held by its one-hot select until the channel takes it.
  logic [NumCand-1:0]              cand;
  logic [NumCand-1:0]              arb_req;
  logic [NumCand-1:0]              arb_grant;
  logic [NumCand-1:0]              arb_after;
  logic [NumCand-1:0]              arb_mask_q;
  logic [NumCand-1:0]              sel;
  logic [NumCand-1:0][FabRspW-1:0] cand_bits;
  logic [FabRspW-1:0]              out_bits;
  logic                            rsp_fire;

  logic                            held_q;
  logic [NumCand-1:0]              held_sel_q;

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      fab_rsp_t transfer;

      // A response of a source in reset is freed, not offered
      cand[e]             = (entry_state_q[e] == ENT_DONE) && !entry_off_q[e];

      transfer            = '0;
      transfer.kind       = FAB_RSP;
      transfer.source     = entry_source_q[e];
      transfer.tag        = entry_tag_q[e];
      transfer.rsp.status = entry_status_q[e];
      transfer.rsp.data   = entry_req_q[e].data;
      cand_bits[e]        = FabRspW'(transfer);
    end

    for (int unsigned b = 0; b < NumBanks; b++) begin
      fab_rsp_t transfer;

      cand[Depth+b]       = msg_full_q[b];

      transfer            = '0;
      transfer.kind       = FAB_SERVING;
      transfer.source     = msg_source_q[b];
      transfer.rsp.status = ST_OK;
      transfer.rsp.data   = DataW'({msg_ticket_q[b], msg_lock_q[b]});
      cand_bits[Depth+b]  = FabRspW'(transfer);
    end
  end

  assign arb_req = held_q ? '0 : cand;

  // Round robin pick
  // The search starts after the last candidate picked, as a plain round robin
  // does, but finds the first request in two levels, in groups of PickW and
  // then among the groups. A flat search over all candidates was built as one
  // chain through every candidate and missed the clock.
  function automatic pick_t pick_first(logic [PickPadW-1:0] request);
    logic  [PickGroups-1:0] group_any;
    logic  [PickGroups-1:0] group_before;
    logic  [  PickPadW-1:0] lower;
    pick_t                  result;

    for (int unsigned g = 0; g < PickGroups; g++) begin
      group_any[g] = |request[g*PickW+:PickW];
    end

    group_before[0] = 1'b0;
    for (int unsigned g = 1; g < PickGroups; g++) begin
      group_before[g] = group_before[g-1] || group_any[g-1];
    end

    for (int unsigned g = 0; g < PickGroups; g++) begin
      lower[g*PickW] = 1'b0;
      for (int unsigned i = 1; i < PickW; i++) begin
        lower[g*PickW+i] = lower[g*PickW+i-1] || request[g*PickW+i-1];
      end
    end

    result.any = |group_any;
    for (int unsigned k = 0; k < PickPadW; k++) begin
      result.first[k] = request[k] && !lower[k] && !group_before[k/PickW];
      result.after[k] = lower[k] || group_before[k/PickW];
    end
    return result;
  endfunction

  pick_t pick_masked;
  pick_t pick_all;

  assign pick_masked = pick_first(PickPadW'(arb_req & arb_mask_q));
  assign pick_all    = pick_first(PickPadW'(arb_req));
  assign arb_grant   = pick_masked.any ? NumCand'(pick_masked.first) : NumCand'(pick_all.first);
  assign arb_after   = pick_masked.any ? NumCand'(pick_masked.after) : NumCand'(pick_all.after);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arb_mask_q <= '1;
    end else if (pick_all.any) begin
      arb_mask_q <= arb_after;
    end
  end

  assign sel             = held_q ? held_sel_q : arb_grant;
  assign fab_rsp_valid_o = held_q || (cand != '0);
  assign rsp_fire        = fab_rsp_valid_o && fab_rsp_ready_i;

  always_comb begin
    out_bits = '0;
    for (int unsigned i = 0; i < NumCand; i++) begin
      out_bits |= cand_bits[i] & {FabRspW{sel[i]}};
    end
  end

  assign fab_rsp_o = fab_rsp_t'(out_bits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= 1'b0;
      held_sel_q <= '0;
    end else begin
      held_q     <= fab_rsp_valid_o && !fab_rsp_ready_i;
      held_sel_q <= sel;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_msg_sent
    assign msg_sent[b] = rsp_fire && sel[Depth+b];
  end

  // ==========================================================================
  // Entry state
  // ==========================================================================
  // A response already on the channel when its source enters reset stays
  // there until it is taken, because a presented transfer may not change.
  logic [Depth-1:0] take_mark;
  logic [Depth-1:0] done_mark;
  logic [Depth-1:0] entry_sent;
  logic [Depth-1:0] entry_flush;

  always_comb begin
    take_mark = '0;
    done_mark = '0;
    for (int unsigned s = 0; s < NumReq; s++) begin
      take_mark |= take_hit[s];
      done_mark |= done_hit[s];
    end
    for (int unsigned e = 0; e < Depth; e++) begin
      entry_sent[e]  = rsp_fire && sel[e];
      entry_flush[e] = entry_off_q[e] && !(held_q && held_sel_q[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_off_q <= '1;
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (entry_load[e]) begin
          entry_off_q[e] <= source_off_next[fab_req_i.source];
        end else begin
          entry_off_q[e] <= source_off_next[entry_source_q[e]];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_state_q  <= {Depth{ENT_FREE}};
      entry_source_q <= '0;
      entry_next_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (entry_free[e]) begin
          if (entry_load[e]) begin
            entry_state_q[e]  <= source_on ? ENT_QUEUED : ENT_FREE;
            entry_source_q[e] <= fab_req_i.source;
          end
        end else if (entry_flush[e] || entry_sent[e]) begin
          entry_state_q[e] <= ENT_FREE;
        end else if (done_mark[e]) begin
          entry_state_q[e] <= ENT_DONE;
        end else if (take_mark[e]) begin
          entry_state_q[e] <= ENT_ISSUED;
        end
      end

      // Link from the source's newest entry
      if ((accept_here & list_valid_q) != '0) begin
        entry_next_q[tail_q[fab_req_i.source]] <= alloc_entry;
      end
    end
  end

  // The operand is dead once the virtual port holds the request, so the
  // response data reuses its flops.
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Depth; e++) begin
      if (entry_free[e]) begin
        if (entry_load[e]) begin
          entry_tag_q[e] <= fab_req_i.tag;
          entry_req_q[e] <= fab_req_i.req;
        end
      end else if (done_mark[e]) begin
        entry_status_q[e]   <= port_rsp_i[entry_source_q[e]].status;
        entry_req_q[e].data <= port_rsp_i[entry_source_q[e]].data;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (req_accept |-> entry_state_q[alloc_entry] == ENT_FREE)
  else $error("table entry allocated twice");

  assert property (fab_req_ready_o |-> $onehot(alloc_onehot))
  else $error("request channel ready with a full table");

  assert property (fab_rsp_valid_o && !fab_rsp_ready_i |=> fab_rsp_valid_o && $stable(fab_rsp_o))
  else $error("presented response changed before it was taken");

  assert property (fab_rsp_valid_o |-> $onehot(sel))
  else $error("response channel select not one-hot");

  assert property ((arb_grant & ~arb_req) == '0)
  else $error("response pick without a candidate");

  assert property ((arb_req != '0) |-> $onehot(arb_grant))
  else $error("candidates left without a pick");

  assert property ((done_mark & take_mark) == '0)
  else $error("entry issued and answered in one cycle");

  for (genvar e = 0; e < Depth; e++) begin : g_entry_check
    assert property (entry_off_q[e] == source_off[entry_source_q[e]])
    else $error("reset flag of entry %0d differs from its source", e);
  end

  for (genvar s = 0; s < NumReq; s++) begin : g_source_check
    assert property (done[s] |-> !in_reset_q[s] && list_valid_q[s]
                                 && entry_state_q[retire_q[s]] == ENT_ISSUED
                                 && entry_source_q[retire_q[s]] == SourceW'(s))
    else $error("core response of source %0d without an entry in flight", s);

    assert property (port_valid_o[s] |-> list_valid_q[s]
                                         && entry_state_q[issue_q[s]] == ENT_QUEUED
                                         && entry_source_q[issue_q[s]] == SourceW'(s))
    else $error("virtual port %0d offered an entry that is not queued", s);

    assert property (issue_valid_q[s] |-> list_valid_q[s])
    else $error("issue pointer of source %0d outside its list", s);
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    assert property (msg_write[b] |-> !msg_full_q[b])
    else $error("now-serving message of bank %0d lost", b);

    assert property (grant_i[b].valid |-> int'(grant_i[b].req_id) < NumReq)
    else $error("grant of bank %0d to an unknown source", b);
  end
`endif

endmodule
