// ============================================================================
// sau_drain.sv
// Release queues, drain handshake and completion offers
// ============================================================================
module sau_drain
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg = SauClusterCfg
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Releases
  input  logic          [       Cfg.num_req-1:0] rel_accept_i,
  input  sau_rel_push_t [Cfg.num_lock_banks-1:0] rel_push_i,
  output logic          [       Cfg.num_req-1:0] rel_room_o,

  // Completion offers and pops
  output sau_rel_cand_t [Cfg.num_lock_banks-1:0][Cfg.num_req-1:0] rel_cand_o,
  input  logic          [Cfg.num_lock_banks-1:0][Cfg.num_req-1:0] rel_pop_i,

  // Releases removed by a force-advance, matched by requester and lock
  /* verilator lint_off UNUSEDSIGNAL */
  input sau_rel_push_t [Cfg.num_lock_banks-1:0] rel_drop_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Drain handshake
  output logic [Cfg.num_req-1:0] drain_req_o,
  input  logic [Cfg.num_req-1:0] drain_ack_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NumReq = Cfg.num_req;
  localparam int unsigned NumBanks = Cfg.num_lock_banks;
  localparam int unsigned Depth = Cfg.release_queue_depth;
  localparam int unsigned CountW = $clog2(Depth + 2);
  localparam int unsigned QuietCycles = Cfg.drain_quiet_cycles;
  localparam int unsigned QuietW = (QuietCycles > 2) ? $clog2(QuietCycles) : 1;

  localparam logic [AgeW-1:0] AgeMax = AgeW'((1 << Cfg.age_bits) - 1);

  typedef struct packed {
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
  } rel_entry_t;

  // Lock bank is the lock number modulo the bank count.
  localparam logic [LockIdW-1:0] BankMask = LockIdW'(NumBanks - 1);

  function automatic logic on_bank(logic [LockIdW-1:0] lock, logic [LockIdW-1:0] bank);
    return (lock & BankMask) == bank;
  endfunction

  // Every rise covers all entries present, so insertion order is also
  // completion order, and the oldest entry of a bank carries the oldest
  // timestamp.
  function automatic sau_rel_cand_t oldest(logic [Depth-1:0] match,
                                           logic [Depth-1:0][Depth-1:0] older,
                                           logic [Depth-1:0][AgeW-1:0] age,
                                           rel_entry_t [Depth-1:0] entries);
    sau_rel_cand_t cand;
    cand       = '0;
    cand.valid = |match;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (match[i] && !(|(match & older[i]))) begin
        cand.age    = cand.age | age[i];
        cand.slot   = cand.slot | SlotW'(i);
        cand.lock   = cand.lock | entries[i].lock;
        cand.ticket = cand.ticket | entries[i].ticket;
      end
    end
    return cand;
  endfunction

  // ==========================================================================
  // Configuration checks
  // ==========================================================================
  if (Depth < 1 || Depth > (1 << SlotW)) begin : g_depth_check
    $error("release_queue_depth %0d does not fit the slot field", Depth);
  end

  if ((NumBanks & (NumBanks - 1)) != 0) begin : g_bank_count_check
    $error("num_lock_banks %0d is not a power of two", NumBanks);
  end

  if (Cfg.age_bits < 1 || Cfg.age_bits > AgeW) begin : g_age_check
    $error("age_bits %0d does not fit the age field", Cfg.age_bits);
  end

  // ==========================================================================
  // Quiet period after the block reset
  // ==========================================================================
  // The count starts at drain_quiet_cycles - 1 in the first cycle out of
  // reset, so a rise is first allowed in the cycle before the first one in
  // which a request may be high.
  logic quiet_done;

  if (QuietCycles > 1) begin : g_quiet
    logic [QuietW-1:0] quiet_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quiet_q <= QuietW'(QuietCycles - 1);
      end else if (quiet_q != '0) begin
        quiet_q <= quiet_q - QuietW'(1);
      end
    end

    assign quiet_done = quiet_q == '0;
  end else begin : g_no_quiet
    assign quiet_done = 1'b1;
  end

  // ==========================================================================
  // Push staging
  // ==========================================================================
  // A push is held for one cycle in a staging register and written to its
  // slot at the end of the next cycle. The staged entry counts as present for
  // the room, the rise and the drop, so every port keeps its cycle. The late
  // push then only decodes into a few bits per requester.
  rel_entry_t [NumBanks-1:0] push_entry_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      push_entry_q[b] <= {rel_push_i[b].lock, rel_push_i[b].ticket};
    end
  end

  // ==========================================================================
  // Release queues
  // ==========================================================================
  for (genvar r = 0; r < NumReq; r++) begin : g_req
    logic          [   Depth-1:0]            valid_q;
    logic          [   Depth-1:0]            covered_q;
    logic          [   Depth-1:0]            done_q;
    rel_entry_t    [   Depth-1:0]            entry_q;
    logic          [   Depth-1:0][ AgeW-1:0] age_q;
    // older_q[i][j] is set when entry j went in before entry i.
    logic          [   Depth-1:0][Depth-1:0] older_q;
    // The offer register does not see this cycle's pop or drop, and its valid
    // bit is masked in the next cycle. That cycle is a busy cycle of the bank,
    // which costs the hand-off nothing and keeps both late inputs off the
    // offer logic.
    sau_rel_cand_t [NumBanks-1:0]            cand_q;
    logic          [NumBanks-1:0]            stale_q;
    logic          [   Depth-1:0]            pop_hit_q;
    logic          [   Depth-1:0]            drop_hit_q;
    logic                                    accept_q;
    logic                                    drain_q;
    logic          [NumBanks-1:0]            stage_bank_q;
    logic          [   Depth-1:0]            stage_slot_q;

    // State as of this cycle, with last cycle's pop and drop applied
    logic          [   Depth-1:0]            valid_now;
    logic          [   Depth-1:0]            covered_now;
    logic          [   Depth-1:0]            done_now;
    sau_rel_cand_t [NumBanks-1:0]            cand_now;

    logic          [   Depth-1:0]            valid_d;
    logic          [   Depth-1:0]            covered_d;
    logic          [   Depth-1:0]            done_d;
    logic          [   Depth-1:0][ AgeW-1:0] age_d;
    logic          [   Depth-1:0][Depth-1:0] older_d;
    sau_rel_cand_t [NumBanks-1:0]            cand_d;
    logic                                    drain_d;

    assign valid_now   = valid_q & ~(pop_hit_q | drop_hit_q);
    assign covered_now = covered_q & ~(pop_hit_q | drop_hit_q);
    assign done_now    = done_q & ~(pop_hit_q | drop_hit_q);

    // ------------------------------------------------------------------------
    // Push
    // ------------------------------------------------------------------------
    logic [NumBanks-1:0] push_hit;
    logic                push_valid;

    always_comb begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        push_hit[b] = rel_push_i[b].valid && (rel_push_i[b].req_id == ReqIdW'(r));
      end
    end

    assign push_valid = |push_hit;

    // ------------------------------------------------------------------------
    // Staged push
    // ------------------------------------------------------------------------
    // The staged entry goes to the slot chosen in its push cycle, which no
    // other write can take in between.
    logic                   stage_valid;
    rel_entry_t             stage_entry;
    logic       [Depth-1:0] write;
    logic       [Depth-1:0] held;
    logic       [Depth-1:0] free_slot;
    rel_entry_t [Depth-1:0] entry_now;

    always_comb begin
      stage_entry = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (stage_bank_q[b]) begin
          stage_entry = stage_entry | push_entry_q[b];
        end
      end
    end

    assign stage_valid = |stage_bank_q;
    assign write       = stage_valid ? stage_slot_q : '0;
    assign held        = valid_now | write;

    for (genvar i = 0; i < Depth; i++) begin : g_entry_now
      assign entry_now[i] = write[i] ? stage_entry : entry_q[i];
    end

    // Lowest free slot
    always_comb begin
      logic taken;
      taken = 1'b0;
      for (int unsigned i = 0; i < Depth; i++) begin
        free_slot[i] = !held[i] && !taken;
        taken        = taken || !held[i];
      end
    end

    // ------------------------------------------------------------------------
    // Pop
    // ------------------------------------------------------------------------
    logic [NumBanks-1:0] pop_bank;
    logic [   Depth-1:0] pop_hit;

    // A pop always takes the slot its bank is offered, so the slot is decoded
    // from the offer register ahead of the grant.
    logic [Depth-1:0][NumBanks-1:0] offer_slot;
    logic [Depth-1:0][NumBanks-1:0] pop_slot;

    always_comb begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        pop_bank[b] = rel_pop_i[b][r];
        for (int unsigned i = 0; i < Depth; i++) begin
          offer_slot[i][b] = cand_q[b].valid && (cand_q[b].slot == SlotW'(i));
          pop_slot[i][b]   = pop_bank[b] && offer_slot[i][b];
        end
      end
      for (int unsigned i = 0; i < Depth; i++) begin
        pop_hit[i] = |pop_slot[i];
      end
    end

    // ------------------------------------------------------------------------
    // Drop
    // ------------------------------------------------------------------------
    logic [NumBanks-1:0] drop_bank;
    logic [   Depth-1:0] drop_hit;

    always_comb begin
      drop_hit = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        drop_bank[b] = rel_drop_i[b].valid && (rel_drop_i[b].req_id == ReqIdW'(r));
        for (int unsigned i = 0; i < Depth; i++) begin
          if (drop_bank[b] && (entry_now[i].lock == rel_drop_i[b].lock)) begin
            drop_hit[i] = held[i];
          end
        end
      end
    end

    // ------------------------------------------------------------------------
    // Drain handshake
    // ------------------------------------------------------------------------
    // A drop leaves the request as it is, so a request whose entries were
    // all dropped still takes its acknowledgment.
    logic ack_taken;
    logic rise;

    assign ack_taken = drain_q && drain_ack_i[r];
    assign rise      = !drain_q && !drain_ack_i[r] && quiet_done && |(held & ~covered_now);
    assign drain_d   = rise || (drain_q && !ack_taken);

    // ------------------------------------------------------------------------
    // Entry update
    // ------------------------------------------------------------------------
    // A rise covers every entry present now, the staged one included, and an
    // acknowledgment completes every covered one. This cycle's pop and drop
    // are left out here and applied through pop_hit_q and drop_hit_q, because
    // both arrive late from the lock banks' decisions. The staged entry is
    // written to a slot that is empty now, so it starts covered only by a rise
    // and never done.
    assign valid_d   = held;
    assign covered_d = rise ? held : covered_now;
    assign done_d    = ack_taken ? covered_now : done_now;

    for (genvar i = 0; i < Depth; i++) begin : g_entry
      assign age_d[i] = !(valid_now[i] && done_now[i]) ? '0
                      : (age_q[i] == AgeMax)         ? AgeMax
                      :                                age_q[i] + AgeW'(1);

      assign older_d[i] = write[i] ? valid_now : (older_q[i] & ~write);
    end

    // ------------------------------------------------------------------------
    // Next offer per bank
    // ------------------------------------------------------------------------
    // Entries done next cycle unless popped or dropped. This cycle's pop and
    // drop are left out here, so the offer built here may still name the
    // entry that leaves.
    logic [Depth-1:0] kept;

    assign kept = valid_now & (ack_taken ? covered_now : done_now);

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      logic [Depth-1:0] on_this_bank;

      for (genvar i = 0; i < Depth; i++) begin : g_on_bank
        assign on_this_bank[i] = on_bank(entry_q[i].lock, LockIdW'(b));
      end

      assign cand_d[b] = oldest(kept & on_this_bank, older_q, age_d, entry_q);

      always_comb begin
        cand_now[b]       = cand_q[b];
        cand_now[b].valid = cand_q[b].valid && !stale_q[b];
      end

      assign rel_cand_o[b][r] = cand_now[b];
    end

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q      <= '0;
        covered_q    <= '0;
        done_q       <= '0;
        age_q        <= '0;
        older_q      <= '0;
        cand_q       <= '0;
        stale_q      <= '0;
        pop_hit_q    <= '0;
        drop_hit_q   <= '0;
        accept_q     <= 1'b0;
        drain_q      <= 1'b0;
        stage_bank_q <= '0;
        stage_slot_q <= '0;
      end else begin
        valid_q      <= valid_d;
        covered_q    <= covered_d;
        done_q       <= done_d;
        age_q        <= age_d;
        older_q      <= older_d;
        cand_q       <= cand_d;
        stale_q      <= pop_bank | drop_bank;
        pop_hit_q    <= pop_hit;
        drop_hit_q   <= drop_hit;
        accept_q     <= rel_accept_i[r];
        drain_q      <= drain_d;
        stage_bank_q <= push_hit;
        stage_slot_q <= free_slot;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (write[i]) begin
          entry_q[i] <= stage_entry;
        end
      end
    end

    assign drain_req_o[r] = drain_q;

    // ------------------------------------------------------------------------
    // Room
    // ------------------------------------------------------------------------
    // The room leaves the unit, so it is counted from its own copies of the
    // staged push and of the slots that left, away from the heavily loaded
    // nets of the slot array.
    logic              staged_q;
    logic [ Depth-1:0] left_q;
    logic [CountW-1:0] used;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        staged_q <= 1'b0;
        left_q   <= '0;
      end else begin
        staged_q <= push_valid;
        left_q   <= pop_hit | drop_hit;
      end
    end

    always_comb begin
      used = CountW'(accept_q) + CountW'(staged_q);
      for (int unsigned i = 0; i < Depth; i++) begin
        used = used + CountW'(valid_q[i] && !left_q[i]);
      end
    end

    assign rel_room_o[r] = used < CountW'(Depth);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Each bit flags one requester.
  logic [  NumReq-1:0] bad_push;
  logic [  NumReq-1:0] bad_push_full;
  logic [  NumReq-1:0] bad_push_unasked;
  logic [  NumReq-1:0] bad_room;
  logic [  NumReq-1:0] bad_pop;
  logic [  NumReq-1:0] bad_flags;
  logic [  NumReq-1:0] bad_order;
  logic [  NumReq-1:0] bad_age_order;
  logic [  NumReq-1:0] bad_cover_order;
  logic [  NumReq-1:0] bad_drain_high;
  logic [  NumReq-1:0] bad_drain_low;
  logic [  NumReq-1:0] bad_offer;
  logic [  NumReq-1:0] ack_all;
  logic [  NumReq-1:0] ack_last_q;
  logic [  NumReq-1:0] drain_all;
  logic [  NumReq-1:0] drop_seen_q;
  logic [NumBanks-1:0] bad_push_bank;
  logic [NumBanks-1:0] bad_drop_bank;

  for (genvar r = 0; r < NumReq; r++) begin : g_req_check
    assign bad_push[r] = !$onehot0(g_req[r].push_hit);
    assign bad_push_full[r] = (g_req[r].push_valid && (&g_req[r].held))
                           || |(g_req[r].write & g_req[r].valid_now);
    assign bad_push_unasked[r] = g_req[r].push_valid && !g_req[r].accept_q;
    assign bad_room[r]         = (rel_accept_i[r] && !rel_room_o[r])
                              || (g_req[r].used > CountW'(Depth))
                              || (g_req[r].staged_q != g_req[r].stage_valid)
                              || (g_req[r].left_q != (g_req[r].pop_hit_q | g_req[r].drop_hit_q));
    assign bad_pop[r] = |(g_req[r].pop_hit & ~(g_req[r].valid_now & g_req[r].done_now));
    assign bad_flags[r]        = |(g_req[r].covered_now & ~g_req[r].valid_now)
                              || |(g_req[r].done_now & ~g_req[r].covered_now);
    assign bad_drain_high[r]   = g_req[r].drain_q
                              && (!quiet_done
                                  || (!(|(g_req[r].covered_now & ~g_req[r].done_now))
                                      && !drop_seen_q[r]));
    assign bad_drain_low[r] = !g_req[r].drain_q && |(g_req[r].covered_now & ~g_req[r].done_now);
    // Offers match the oldest completion of the entries, except in the
    // cycle after a pop or drop on the bank, which offers nothing.
    always_comb begin
      bad_offer[r] = 1'b0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        logic          [Depth-1:0] match;
        sau_rel_cand_t             expected;
        for (int unsigned i = 0; i < Depth; i++) begin
          match[i] = g_req[r].valid_now[i] && g_req[r].done_now[i]
                  && on_bank(g_req[r].entry_q[i].lock, LockIdW'(b));
        end
        expected = oldest(match, g_req[r].older_q, g_req[r].age_q, g_req[r].entry_q);
        if (g_req[r].stale_q[b]) begin
          expected.valid = 1'b0;
        end
        if (g_req[r].cand_now[b].valid != expected.valid
            || (expected.valid && g_req[r].cand_now[b] != expected)) begin
          bad_offer[r] = 1'b1;
        end
      end
    end

    // A drop may leave the request high with nothing covered.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drop_seen_q[r] <= 1'b0;
      end else begin
        drop_seen_q[r] <= g_req[r].drain_d && (drop_seen_q[r] || |g_req[r].drop_hit);
      end
    end

    assign ack_all[r]   = g_req[r].ack_taken;
    assign drain_all[r] = g_req[r].drain_q;

    // Pairwise order of the live entries
    always_comb begin
      bad_order[r]       = 1'b0;
      bad_age_order[r]   = 1'b0;
      bad_cover_order[r] = 1'b0;
      for (int unsigned i = 0; i < Depth; i++) begin
        for (int unsigned j = 0; j < Depth; j++) begin
          if (i != j && g_req[r].valid_now[i] && g_req[r].valid_now[j]) begin
            if (g_req[r].older_q[i][j] == g_req[r].older_q[j][i]) begin
              bad_order[r] = 1'b1;
            end
            if (g_req[r].older_q[i][j] && g_req[r].covered_now[i] && !g_req[r].covered_now[j]) begin
              bad_cover_order[r] = 1'b1;
            end
            if (g_req[r].older_q[i][j] && g_req[r].done_now[i] && g_req[r].done_now[j]
                && (g_req[r].age_q[j] < g_req[r].age_q[i])) begin
              bad_age_order[r] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Pushes and room
  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_push == '0)
  else $error("two pushes for one requester: %h", bad_push);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_push_full == '0)
  else $error("push into a full release queue: %h", bad_push_full);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_push_unasked == '0)
  else $error("push without an accepted release: %h", bad_push_unasked);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_room == '0)
  else $error("release accepted without room: %h", bad_room);

  // Pops
  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_pop == '0)
  else $error("pop of a slot without a completion: %h", bad_pop);

  for (genvar b = 0; b < NumBanks; b++) begin : g_offer_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rel_pop_i[b]))
    else $error("bank %0d: pop of more than one requester", b);

    for (genvar r = 0; r < NumReq; r++) begin : g_pop_offered
      // Also refuses a second pop in the cycle after the first, while the
      // offer register still holds the entry that left.
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       rel_pop_i[b][r] |-> rel_cand_o[b][r].valid)
      else $error("bank %0d: pop of requester %0d, which it was not offered", b, r);
    end

    assign bad_push_bank[b] = rel_push_i[b].valid && !on_bank(rel_push_i[b].lock, LockIdW'(b));
    assign bad_drop_bank[b] = rel_drop_i[b].valid && !on_bank(rel_drop_i[b].lock, LockIdW'(b));

    // A bank executing a force-advance is busy and executes nothing else.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rel_drop_i[b].valid |-> (rel_pop_i[b] == '0) && !rel_push_i[b].valid)
    else $error("bank %0d: drop in the cycle of its own pop or push", b);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rel_drop_i[b].valid |-> (int'(rel_drop_i[b].req_id) < NumReq))
    else $error("bank %0d: drop of an unknown requester", b);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_push_bank == '0)
  else $error("push of a lock of another bank: %h", bad_push_bank);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_drop_bank == '0)
  else $error("drop of a lock of another bank: %h", bad_drop_bank);

  // Entry flags and order
  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_offer == '0)
  else $error("completion offer registers disagree with the entries: %h", bad_offer);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_flags == '0)
  else $error("entry flags out of order: %h", bad_flags);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_order == '0)
  else $error("live entries without insertion order: %h", bad_order);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_cover_order == '0)
  else $error("entry covered before an older one: %h", bad_cover_order);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_age_order == '0)
  else $error("entry completed before an older one: %h", bad_age_order);

  // Drain handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_last_q <= '0;
    end else begin
      ack_last_q <= ack_all;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (drain_all & ack_last_q) == '0)
  else $error("drain request high in the cycle after an acknowledgment: %h", drain_all);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_drain_high == '0)
  else $error("drain request high with nothing to complete or while quiet: %h", bad_drain_high);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_drain_low == '0)
  else $error("covered entry left without a drain request: %h", bad_drain_low);
`endif

endmodule
