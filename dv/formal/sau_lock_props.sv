// ============================================================================
// sau_lock_props.sv
// Ticket lock properties of one lock bank
// ============================================================================
module sau_lock_props
  import sau_pkg::*;
#(
  parameter sau_cfg_t    Cfg    = SauFormalCfg,
  parameter int unsigned BankId = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Only some fields of the bank's transfers are checked.
  /* verilator lint_off UNUSEDSIGNAL */

  // Bank ports
  input sau_lock_evt_t                                          evt_i,
  input logic                                                   busy_i,
  input logic            [                     Cfg.num_req-1:0] in_reset_i,
  input sau_grant_t                                             grant_i,
  input sau_bcast_t                                             bcast_i,
  input sau_rel_push_t                                          rel_push_i,
  input sau_wait_entry_t [                     Cfg.num_req-1:0] wait_entry_i,
  input sau_cancel_rec_t [                     Cfg.num_req-1:0] cancel_rec_i,
  input sau_wait_set_t                                          wait_set_i,
  input sau_wait_cancel_t                                       wait_cancel_i,
  input sau_lookup_t                                            lookup_i,
  input sau_lock_entry_t [Cfg.num_locks/Cfg.num_lock_banks-1:0] lock_table_i,

  // Bank internals
  input sau_result_t                                            rsp_next_i,
  input sau_cmd_rsp_t                                           cmd_rsp_next_i,
  input sau_lock_evt_t                                          exec_i,
  input logic            [Cfg.num_locks/Cfg.num_lock_banks-1:0] exec_sel_i,
  input logic            [                     Cfg.num_req-1:0] req_sel_i,
  input logic                                                   loop_active_i,
  input logic            [                         LockIdW-1:0] loop_lock_i,
  input logic            [                         TicketW-1:0] loop_cand_i,
  input logic            [                         TicketW-1:0] loop_next_i,
  input logic            [Cfg.num_locks/Cfg.num_lock_banks-1:0] loop_sel_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NumReq     = Cfg.num_req;
  localparam int unsigned NumBanks   = Cfg.num_lock_banks;
  localparam int unsigned BankSelW   = $clog2(NumBanks);
  localparam int unsigned NumEntries = Cfg.num_locks / NumBanks;
  localparam int unsigned IndexW     = (NumEntries > 1) ? $clog2(NumEntries) : 1;
  localparam int unsigned TktW       = Cfg.ticket_bits;
  localparam int unsigned ReqCountW  = $clog2(NumReq + 4);
  localparam int unsigned CountW     = ((TktW > ReqCountW) ? TktW : ReqCountW) + 1;

  // An advance that acts broadcasts at most this many cycles after its
  // acceptance, after num_req - 1 skips and a final step.
  localparam int unsigned HandOff    = NumReq + 2;

  localparam logic [TicketW-1:0] TicketMask = TicketW'((1 << TktW) - 1);

  typedef logic [TktW-1:0]   tkt_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [CountW-1:0] count_t;

  function automatic index_t index_of(logic [LockIdW-1:0] lock);
    return index_t'(lock >> BankSelW);
  endfunction

  function automatic logic [LockIdW-1:0] lock_of(index_t index);
    return LockIdW'((LockIdW'(index) << BankSelW) | LockIdW'(BankId));
  endfunction

  function automatic logic same_ticket(logic [TicketW-1:0] value, tkt_t ticket);
    return value == TicketW'(ticket);
  endfunction

  // ==========================================================================
  // Execute cycle
  // ==========================================================================
  sau_lock_evt_t exec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exec_q <= '0;
    end else begin
      exec_q <= evt_i;
    end
  end

  index_t            exec_index;
  logic [NumReq-1:0] exec_req;
  tkt_t              rsp_ticket;
  logic              take_ok;
  logic              take_grant;
  logic              take_wait;
  logic              cancel_ok;
  logic              release_ok;
  logic              force_check;
  logic              force_ok;
  logic              exec_advance;

  assign exec_index = index_of(exec_q.lock);
  assign rsp_ticket = rsp_next_i.rsp.data[TktW-1:0];

  for (genvar r = 0; r < NumReq; r++) begin : g_exec_req
    assign exec_req[r] = exec_q.req_id == ReqIdW'(r);
  end

  assign take_ok      = rsp_next_i.valid && (exec_q.kind == EV_TAKE)
                     && (rsp_next_i.rsp.status == ST_OK);
  assign take_grant   = take_ok && rsp_next_i.rsp.data[TakeGrantedBit];
  assign take_wait    = take_ok && !rsp_next_i.rsp.data[TakeGrantedBit];
  assign cancel_ok    = wait_cancel_i.valid;
  assign release_ok   = rel_push_i.valid;
  assign force_check  = cmd_rsp_next_i.valid && (exec_q.kind == EV_FORCE);
  assign force_ok     = force_check && (cmd_rsp_next_i.status == ST_OK);
  assign exec_advance = exec_q.valid && (exec_q.kind inside {EV_COMPLETE, EV_FORCE});

  // ==========================================================================
  // Ghost lock table
  // ==========================================================================
  // The ghost follows the bank's outputs. The skip loop is predicted from the
  // waiter table, and the bank is checked against the prediction.
  sau_lock_state_e [NumEntries-1:0]             state_q;
  logic            [NumEntries-1:0][ReqIdW-1:0] owner_q;
  tkt_t            [NumEntries-1:0]             serving_q;
  tkt_t            [NumEntries-1:0]             next_q;
  logic            [NumEntries-1:0][NumReq-1:0] holder_q;
  logic            [NumEntries-1:0][NumReq-1:0] issued_q;
  logic            [NumEntries-1:0][NumReq-1:0] canceled_q;
  tkt_t            [NumEntries-1:0][NumReq-1:0] ticket_q;

  logic                                         loop_q;
  index_t                                       loop_index_q;
  tkt_t                                         loop_cand_q;

  // Advance check
  logic serving_match;
  logic complete_acts;
  logic force_acts;
  logic advance_acts;

  assign serving_match = same_ticket(exec_q.ticket, serving_q[exec_index]);
  assign complete_acts = (exec_q.kind == EV_COMPLETE)
                      && (state_q[exec_index] == LOCK_RELEASING)
                      && (owner_q[exec_index] == exec_q.req_id) && serving_match;
  assign force_acts    = (exec_q.kind == EV_FORCE)
                      && (state_q[exec_index] != LOCK_FREE) && serving_match;
  assign advance_acts  = exec_q.valid && (complete_acts || force_acts);

  // ==========================================================================
  // Loop step prediction
  // ==========================================================================
  logic [LockIdW-1:0] step_lock;
  logic [ NumReq-1:0] step_live;
  logic [ NumReq-1:0] step_record;
  logic [ NumReq-1:0] step_canceled;
  logic [ NumReq-1:0] step_reset;
  logic [ NumReq-1:0] step_issued;
  logic [ReqIdW-1:0]  live_req;
  logic               step_free;
  logic               step_grant;
  logic               step_final;
  logic               step_skip;
  logic               skip_ok;

  assign step_lock = lock_of(loop_index_q);

  for (genvar r = 0; r < NumReq; r++) begin : g_step
    logic entry_on;

    assign entry_on = (wait_entry_i[r].lock == step_lock)
                   && same_ticket(wait_entry_i[r].ticket, loop_cand_q);

    assign step_live[r]     = entry_on && (wait_entry_i[r].state == WAIT_WAITING) && !in_reset_i[r];
    assign step_reset[r]    = entry_on && (wait_entry_i[r].state == WAIT_WAITING) && in_reset_i[r];
    assign step_canceled[r] = entry_on && (wait_entry_i[r].state == WAIT_CANCELED);
    assign step_record[r]   = cancel_rec_i[r].canceled && (cancel_rec_i[r].lock == step_lock)
                           && same_ticket(cancel_rec_i[r].ticket, loop_cand_q);

    assign step_issued[r] = issued_q[loop_index_q][r] && (ticket_q[loop_index_q][r] == loop_cand_q)
                         && (canceled_q[loop_index_q][r] || in_reset_i[r]);
  end

  always_comb begin
    live_req = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (step_live[r]) begin
        live_req = ReqIdW'(r);
      end
    end
  end

  assign step_free  = loop_q && (loop_cand_q == next_q[loop_index_q]);
  assign step_grant = loop_q && !step_free && (|step_live);
  assign step_final = step_free || step_grant;
  assign step_skip  = loop_q && !step_final;
  assign skip_ok    = step_skip && (|(step_record | step_canceled | step_reset));

  // ==========================================================================
  // Ghost update
  // ==========================================================================
  index_t grant_index;
  index_t push_index;

  assign grant_index = index_of(grant_i.lock);
  assign push_index  = index_of(rel_push_i.lock);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= '0;
      owner_q      <= '0;
      serving_q    <= '0;
      next_q       <= '0;
      holder_q     <= '0;
      issued_q     <= '0;
      canceled_q   <= '0;
      /* verilator lint_off WIDTHCONCAT */
      ticket_q     <= '0;
      /* verilator lint_on WIDTHCONCAT */
      loop_q       <= 1'b0;
      loop_index_q <= '0;
      loop_cand_q  <= '0;
    end else begin
      // Requester resets cancel every ticket still waiting
      for (int unsigned e = 0; e < NumEntries; e++) begin
        canceled_q[e] <= canceled_q[e] | (issued_q[e] & in_reset_i);
      end

      // Port events
      if (take_ok) begin
        next_q[exec_index] <= next_q[exec_index] + tkt_t'(1);
      end
      if (take_grant) begin
        state_q[exec_index]  <= LOCK_HELD;
        owner_q[exec_index]  <= exec_q.req_id;
        holder_q[exec_index] <= exec_req;
      end
      if (take_wait) begin
        for (int unsigned r = 0; r < NumReq; r++) begin
          if (exec_req[r]) begin
            issued_q[exec_index][r]   <= 1'b1;
            canceled_q[exec_index][r] <= 1'b0;
            ticket_q[exec_index][r]   <= rsp_ticket;
          end
        end
      end
      if (cancel_ok) begin
        for (int unsigned r = 0; r < NumReq; r++) begin
          if (exec_req[r]) begin
            canceled_q[exec_index][r] <= 1'b1;
          end
        end
      end
      if (release_ok) begin
        state_q[push_index] <= LOCK_RELEASING;
        for (int unsigned r = 0; r < NumReq; r++) begin
          if (rel_push_i.req_id == ReqIdW'(r)) begin
            holder_q[push_index][r] <= 1'b0;
          end
        end
      end
      if (force_ok) begin
        holder_q[exec_index] <= '0;
      end

      // Advance start
      if (advance_acts) begin
        loop_q       <= 1'b1;
        loop_index_q <= exec_index;
        loop_cand_q  <= serving_q[exec_index] + tkt_t'(1);
      end

      // A force-advance leaves its lock releasing with no owner while the
      // loop runs.
      if (advance_acts && (exec_q.kind == EV_FORCE)) begin
        state_q[exec_index] <= LOCK_RELEASING;
        owner_q[exec_index] <= '0;
      end

      // Loop step
      if (step_free) begin
        loop_q                  <= 1'b0;
        state_q[loop_index_q]   <= LOCK_FREE;
        owner_q[loop_index_q]   <= '0;
        serving_q[loop_index_q] <= loop_cand_q;
      end
      if (step_grant) begin
        loop_q                  <= 1'b0;
        state_q[loop_index_q]   <= LOCK_HELD;
        owner_q[loop_index_q]   <= live_req;
        serving_q[loop_index_q] <= loop_cand_q;
      end
      if (step_skip) begin
        loop_cand_q <= loop_cand_q + tkt_t'(1);
        for (int unsigned r = 0; r < NumReq; r++) begin
          if (step_issued[r]) begin
            issued_q[loop_index_q][r]   <= 1'b0;
            canceled_q[loop_index_q][r] <= 1'b0;
          end
        end
      end

      // Grants seen at the bank outputs
      if (grant_i.valid) begin
        for (int unsigned r = 0; r < NumReq; r++) begin
          if (grant_i.req_id == ReqIdW'(r)) begin
            holder_q[grant_index][r]   <= 1'b1;
            issued_q[grant_index][r]   <= 1'b0;
            canceled_q[grant_index][r] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Delayed step and advance results
  // ==========================================================================
  // The proof form reads these where the simulation form uses ##1.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               step_q;
  logic               final_q;
  logic               skip_ok_q;
  tkt_t               cand_q;
  logic [LockIdW-1:0] step_lock_q;
  logic               advance_q;
  logic               advance_acts_q;
  sau_lookup_t        lookup_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q         <= 1'b0;
      final_q        <= 1'b0;
      skip_ok_q      <= 1'b0;
      cand_q         <= '0;
      step_lock_q    <= '0;
      advance_q      <= 1'b0;
      advance_acts_q <= 1'b0;
      lookup_q       <= '0;
    end else begin
      step_q         <= loop_q;
      final_q        <= step_final;
      skip_ok_q      <= skip_ok;
      cand_q         <= loop_cand_q;
      step_lock_q    <= step_lock;
      advance_q      <= exec_advance;
      advance_acts_q <= advance_acts;
      lookup_q       <= lookup_i;
    end
  end

  // ==========================================================================
  // Hand-off timing
  // ==========================================================================
  // The age counts cycles from the acceptance of an advance, so the broadcast
  // of an advance with k skips is seen at age k + 3.
  logic               open_q;
  count_t             age_q;
  logic [LockIdW-1:0] open_lock_q;
  count_t             steps_q;
  logic               evt_advance;

  assign evt_advance = evt_i.valid && (evt_i.kind inside {EV_COMPLETE, EV_FORCE});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      age_q       <= '0;
      open_lock_q <= '0;
      steps_q     <= '0;
    end else begin
      if (evt_advance) begin
        open_q      <= 1'b1;
        age_q       <= count_t'(1);
        open_lock_q <= evt_i.lock;
      end else if (open_q) begin
        if (bcast_i.valid || ((age_q == count_t'(2)) && !loop_active_i)) begin
          open_q <= 1'b0;
        end
        if (age_q != '1) begin
          age_q <= age_q + count_t'(1);
        end
      end

      if (!loop_active_i) begin
        steps_q <= '0;
      end else if (steps_q != '1) begin
        steps_q <= steps_q + count_t'(1);
      end
    end
  end

  // ==========================================================================
  // Issued tickets
  // ==========================================================================
  logic [NumEntries-1:0] books_ok;
  logic [NumEntries-1:0] unique_ok;
  logic [NumEntries-1:0] one_holder;

  for (genvar e = 0; e < NumEntries; e++) begin : g_books
    logic   looping;
    tkt_t   outstanding;
    tkt_t   span;
    count_t waiting;

    // Tickets from the loop candidate, or from serving + 1, up to next are
    // issued and neither served nor skipped.
    assign looping     = loop_q && (loop_index_q == index_t'(e));
    assign outstanding = next_q[e] - serving_q[e];
    assign span        = next_q[e] - (looping ? loop_cand_q : serving_q[e] + tkt_t'(1));

    always_comb begin
      waiting = '0;
      for (int unsigned r = 0; r < NumReq; r++) begin
        waiting = waiting + count_t'(issued_q[e][r]);
      end
    end

    assign books_ok[e] = (state_q[e] inside {LOCK_FREE, LOCK_HELD, LOCK_RELEASING})
                      && (((state_q[e] == LOCK_FREE) && !looping)
                          ? (outstanding == '0) && (waiting == '0)
                          : (outstanding != '0) && (count_t'(outstanding) <= count_t'(NumReq))
                            && (waiting == count_t'(span)));

    always_comb begin
      unique_ok[e] = 1'b1;
      for (int unsigned r = 0; r < NumReq; r++) begin
        for (int unsigned s = 0; s < NumReq; s++) begin
          if ((r != s) && issued_q[e][r] && issued_q[e][s] && (ticket_q[e][r] == ticket_q[e][s])) begin
            unique_ok[e] = 1'b0;
          end
        end
      end
    end

    assign one_holder[e] = (holder_q[e] & (holder_q[e] - 1'b1)) == '0;
  end

  logic exec_fresh;
  logic grant_owed;
  logic cancel_owed;

  always_comb begin
    exec_fresh  = 1'b1;
    grant_owed  = 1'b0;
    cancel_owed = 1'b0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      if (issued_q[exec_index][r] && (exec_req[r] || (ticket_q[exec_index][r] == rsp_ticket))) begin
        exec_fresh = 1'b0;
      end
      if ((grant_i.req_id == ReqIdW'(r)) && issued_q[grant_index][r] && !canceled_q[grant_index][r]
          && !in_reset_i[r] && same_ticket(grant_i.ticket, ticket_q[grant_index][r])) begin
        grant_owed = 1'b1;
      end
      if (exec_req[r] && issued_q[exec_index][r] && !canceled_q[exec_index][r]
          && (ticket_q[exec_index][r] == rsp_ticket)) begin
        cancel_owed = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Mutual exclusion
  // ==========================================================================
  logic [NumReq-1:0] push_req;

  for (genvar r = 0; r < NumReq; r++) begin : g_push_req
    assign push_req[r] = rel_push_i.req_id == ReqIdW'(r);
  end

  logic mutex_one_holder;
  logic mutex_take;
  logic mutex_loop;
  logic mutex_release;

  assign mutex_one_holder = &one_holder;
  assign mutex_take       = (holder_q[exec_index] == '0) && (state_q[exec_index] == LOCK_FREE);
  assign mutex_loop       = holder_q[grant_index] == '0;
  assign mutex_release    = holder_q[push_index] == push_req;

  // ==========================================================================
  // Ticket order
  // ==========================================================================
  logic order_take_grant;
  logic order_take_wait;
  logic order_lookup;
  logic order_cand;
  logic order_grant;
  logic order_final;

  assign order_take_grant = (rsp_ticket == serving_q[exec_index])
                         && (serving_q[exec_index] == next_q[exec_index])
                         && ((rsp_next_i.rsp.data[TicketW-1:0] & ~TicketMask) == '0);
  assign order_take_wait  = (state_q[exec_index] != LOCK_FREE) && (rsp_ticket == next_q[exec_index])
                         && wait_set_i.valid && same_ticket(wait_set_i.ticket, rsp_ticket)
                         && (wait_set_i.lock == exec_q.lock);
  assign order_lookup     = !loop_q || lookup_q.valid;
  assign order_cand       = (lookup_q.lock == step_lock) && same_ticket(lookup_q.ticket, loop_cand_q);
  assign order_grant      = step_grant && (grant_i.lock == step_lock) && (grant_i.req_id == live_req)
                         && same_ticket(grant_i.ticket, loop_cand_q);
  assign order_final      = bcast_i.valid && (bcast_i.lock == step_lock_q)
                         && same_ticket(bcast_i.serving, cand_q);

  // ==========================================================================
  // Tickets served or canceled once
  // ==========================================================================
  logic tickets_issue;
  logic tickets_take_grant;
  logic tickets_grant;
  logic tickets_skip;
  logic tickets_free;
  logic tickets_cancel;

  assign tickets_issue      = (rsp_ticket == next_q[exec_index]) && exec_fresh;
  assign tickets_take_grant = issued_q[exec_index] == '0;
  assign tickets_grant      = grant_owed;
  assign tickets_skip       = |step_issued;
  assign tickets_free       = issued_q[loop_index_q] == '0;
  assign tickets_cancel     = cancel_owed;

  // ==========================================================================
  // Hand-off
  // ==========================================================================
  logic handoff_acts;
  logic handoff_force;
  logic handoff_steps;
  logic handoff_bound;
  logic handoff_bcast;
  logic handoff_busy;

  assign handoff_acts  = loop_active_i == advance_acts_q;
  assign handoff_force = cmd_rsp_next_i.status == (force_acts ? ST_OK : ST_STALE);
  assign handoff_steps = steps_q < count_t'(NumReq);
  assign handoff_bound = age_q <= count_t'(HandOff);
  assign handoff_bcast = open_q && (age_q >= count_t'(3)) && (bcast_i.lock == open_lock_q);
  assign handoff_busy  = busy_i == (open_q && ((age_q == count_t'(1)) || loop_active_i));

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // These tie the bank and the waiter table to the ghost state. The proofs
  // need them for induction and assert them in every run.
  tkt_t loop_serving;
  tkt_t loop_next;

  assign loop_serving = serving_q[loop_index_q];
  assign loop_next    = next_q[loop_index_q];

  logic inv_exec;
  logic inv_loop;
  logic inv_window;
  logic inv_open;
  logic inv_busy;
  logic inv_step;
  logic tickets_books;

  assign inv_exec = (exec_i == exec_q)
                 && (!exec_q.valid
                     || ((exec_sel_i == NumEntries'(32'(1) << index_of(exec_q.lock)))
                         && (req_sel_i == NumReq'(32'(1) << exec_q.req_id))));

  assign inv_loop = (loop_active_i == loop_q)
                 && (!loop_q || ((loop_lock_i == step_lock) && same_ticket(loop_cand_i, loop_cand_q)
                                 && same_ticket(loop_next_i, loop_next)
                                 && (loop_sel_i == NumEntries'(32'(1) << loop_index_q))));

  assign inv_window = !loop_q
                   || ((tkt_t'(loop_cand_q - loop_serving) != '0)
                       && (tkt_t'(loop_cand_q - loop_serving - tkt_t'(1))
                           <= tkt_t'(loop_next - loop_serving - tkt_t'(1)))
                       && open_q && (open_lock_q == step_lock)
                       && (age_q == count_t'(tkt_t'(loop_cand_q - loop_serving)) + count_t'(1))
                       && !exec_q.valid);

  assign inv_open = open_q
                  ? ((age_q == count_t'(1))
                     ? (exec_advance && !loop_q && !step_q)
                     : ((age_q == steps_q + count_t'(2))
                        && (loop_q
                            || ((age_q == count_t'(2)) && !advance_acts_q && !step_q)
                            || (step_q && final_q))))
                  : (!loop_q && (steps_q == '0) && !step_q && !exec_advance);

  assign inv_busy = busy_i == (open_q && ((age_q == count_t'(1)) || loop_q));
  assign inv_step = !step_q || (final_q != loop_q);

  assign tickets_books = (&books_ok) && (&unique_ok);

  // Lock table and holders
  logic [NumEntries-1:0] inv_table;
  logic [NumEntries-1:0] inv_holder;
  logic [NumEntries-1:0] inv_owner;

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry_inv
    logic looping;

    assign looping = loop_q && (loop_index_q == index_t'(e));

    assign inv_table[e] = (lock_table_i[e].state == state_q[e]) && (lock_table_i[e].owner == owner_q[e])
                       && same_ticket(lock_table_i[e].next, next_q[e])
                       && same_ticket(lock_table_i[e].serving, serving_q[e]);

    assign inv_holder[e] = holder_q[e] == (((state_q[e] == LOCK_HELD) && !looping)
                                           ? (NumReq'(1) << owner_q[e]) : '0);

    // The owner keeps no other ticket of its lock
    assign inv_owner[e] = (state_q[e] == LOCK_FREE) || looping
                       || ((32'(owner_q[e]) < NumReq) && !(|(issued_q[e] & (NumReq'(1) << owner_q[e]))));
  end

  // Waiter table
  logic [NumEntries-1:0][NumReq-1:0] inv_window_req;
  logic [NumEntries-1:0][NumReq-1:0] inv_waiter;
  logic [    NumReq-1:0]             inv_range;

  for (genvar e = 0; e < NumEntries; e++) begin : g_waiter_inv
    for (genvar r = 0; r < NumReq; r++) begin : g_req
      tkt_t base;
      logic entry_here;
      logic record_here;

      assign base = (loop_q && (loop_index_q == index_t'(e))) ? loop_cand_q
                  : tkt_t'(serving_q[e] + tkt_t'(1));

      // Issued tickets lie in the outstanding window
      assign inv_window_req[e][r] = !issued_q[e][r]
                                 || (tkt_t'(ticket_q[e][r] - base) < tkt_t'(next_q[e] - base));

      // The waiter table holds every issued ticket, once
      assign entry_here  = (wait_entry_i[r].state != WAIT_FREE)
                        && (wait_entry_i[r].lock == lock_of(index_t'(e)));
      assign record_here = cancel_rec_i[r].canceled && (cancel_rec_i[r].lock == lock_of(index_t'(e)));

      assign inv_waiter[e][r] = (issued_q[e][r] == (entry_here || record_here))
                             && !(entry_here && record_here)
                             && (!entry_here
                                 || (same_ticket(wait_entry_i[r].ticket, ticket_q[e][r])
                                     && (canceled_q[e][r] == (wait_entry_i[r].state == WAIT_CANCELED))))
                             && (!record_here
                                 || (same_ticket(cancel_rec_i[r].ticket, ticket_q[e][r])
                                     && canceled_q[e][r]));
    end
  end

  for (genvar r = 0; r < NumReq; r++) begin : g_range_inv
    assign inv_range[r] = (wait_entry_i[r].state inside {WAIT_FREE, WAIT_WAITING, WAIT_CANCELED})
                       && ((wait_entry_i[r].state == WAIT_FREE)
                           || ((32'(wait_entry_i[r].lock) < Cfg.num_locks)
                               && ((wait_entry_i[r].ticket & ~TicketMask) == '0)))
                       && (!cancel_rec_i[r].canceled
                           || ((32'(cancel_rec_i[r].lock) < Cfg.num_locks)
                               && ((cancel_rec_i[r].ticket & ~TicketMask) == '0)));
  end

  logic inv_entries;
  logic inv_waiters;

  assign inv_entries = (&inv_table) && (&inv_holder) && (&inv_owner);
  assign inv_waiters = (&inv_window_req) && (&inv_waiter) && (&inv_range);

`ifdef FORMAL
  // ==========================================================================
  // Proof form
  // ==========================================================================
`ifdef SAU_PROVE_MUTEX
  mutex_one_holder_a: assert property (@(posedge clk_i) !rst_ni || mutex_one_holder);
  mutex_take_a:       assert property (@(posedge clk_i) !rst_ni || !take_grant || mutex_take);
  mutex_loop_a:       assert property (@(posedge clk_i) !rst_ni || !grant_i.valid || mutex_loop);
  mutex_release_a:    assert property (@(posedge clk_i) !rst_ni || !release_ok || mutex_release);
`endif

`ifdef SAU_PROVE_ORDER
  order_take_grant_a: assert property (@(posedge clk_i) !rst_ni || !take_grant || order_take_grant);
  order_take_wait_a:  assert property (@(posedge clk_i) !rst_ni || !take_wait || order_take_wait);
  order_lookup_a:     assert property (@(posedge clk_i) !rst_ni || order_lookup);
  order_cand_a:       assert property (@(posedge clk_i) !rst_ni || !loop_q || order_cand);
  order_grant_a:      assert property (@(posedge clk_i) !rst_ni || (grant_i.valid == step_grant));
  order_grant_id_a:   assert property (@(posedge clk_i) !rst_ni || !grant_i.valid || order_grant);
  order_skip_a:       assert property (@(posedge clk_i) !rst_ni || !step_q || skip_ok_q || bcast_i.valid);
  order_final_a:      assert property (@(posedge clk_i) !rst_ni || !step_q || !final_q || order_final);
  order_bcast_a:      assert property (@(posedge clk_i) !rst_ni || !bcast_i.valid || step_q);
`endif

`ifdef SAU_PROVE_TICKETS
  tickets_issue_a:      assert property (@(posedge clk_i) !rst_ni || !take_ok || tickets_issue);
  tickets_take_grant_a: assert property (@(posedge clk_i) !rst_ni || !take_grant || tickets_take_grant);
  tickets_grant_a:      assert property (@(posedge clk_i) !rst_ni || !grant_i.valid || tickets_grant);
  tickets_skip_a:       assert property (@(posedge clk_i) !rst_ni || !step_skip || tickets_skip);
  tickets_free_a:       assert property (@(posedge clk_i) !rst_ni || !step_free || tickets_free);
  tickets_cancel_a:     assert property (@(posedge clk_i) !rst_ni || !cancel_ok || tickets_cancel);
`endif

`ifdef SAU_PROVE_HANDOFF
  handoff_acts_a:  assert property (@(posedge clk_i) !rst_ni || !advance_q || handoff_acts);
  handoff_force_a: assert property (@(posedge clk_i) !rst_ni || !force_check || handoff_force);
  handoff_steps_a: assert property (@(posedge clk_i) !rst_ni || !loop_active_i || handoff_steps);
  handoff_bound_a: assert property (@(posedge clk_i) !rst_ni || !open_q || handoff_bound);
  handoff_bcast_a: assert property (@(posedge clk_i) !rst_ni || !bcast_i.valid || handoff_bcast);
  handoff_busy_a:  assert property (@(posedge clk_i) !rst_ni || handoff_busy);
`endif

`ifdef SAU_INVARIANTS
  tickets_books_a: assert property (@(posedge clk_i) !rst_ni || tickets_books);
  inv_exec_a:      assert property (@(posedge clk_i) !rst_ni || inv_exec);
  inv_loop_a:      assert property (@(posedge clk_i) !rst_ni || inv_loop);
  inv_window_a:    assert property (@(posedge clk_i) !rst_ni || inv_window);
  inv_open_a:      assert property (@(posedge clk_i) !rst_ni || inv_open);
  inv_busy_a:      assert property (@(posedge clk_i) !rst_ni || inv_busy);
  inv_step_a:      assert property (@(posedge clk_i) !rst_ni || inv_step);
  inv_entries_a:   assert property (@(posedge clk_i) !rst_ni || inv_entries);
  inv_waiters_a:   assert property (@(posedge clk_i) !rst_ni || inv_waiters);
`endif

`ifdef SAU_COVER
  // Antecedents
  take_grant_c:     cover property (@(posedge clk_i) rst_ni && take_grant);
  take_wait_c:      cover property (@(posedge clk_i) rst_ni && take_wait);
  release_c:        cover property (@(posedge clk_i) rst_ni && release_ok);
  cancel_c:         cover property (@(posedge clk_i) rst_ni && cancel_ok);
  grant_c:          cover property (@(posedge clk_i) rst_ni && grant_i.valid);
  free_c:           cover property (@(posedge clk_i) rst_ni && step_free);
  skip_record_c:    cover property (@(posedge clk_i) rst_ni && step_skip && (|step_record));
  skip_canceled_c:  cover property (@(posedge clk_i) rst_ni && step_skip && (|step_canceled));
  skip_reset_c:     cover property (@(posedge clk_i) rst_ni && step_skip && (|step_reset));
  force_acts_c:     cover property (@(posedge clk_i) rst_ni && force_ok);
  force_stale_c:    cover property (@(posedge clk_i) rst_ni && force_check && !force_ok);
  complete_acts_c:  cover property (@(posedge clk_i) rst_ni && advance_acts && (exec_q.kind == EV_COMPLETE));
  complete_stale_c: cover property (@(posedge clk_i) rst_ni && exec_advance && !advance_acts
                                    && (exec_q.kind == EV_COMPLETE));
  bcast_c:          cover property (@(posedge clk_i) rst_ni && bcast_i.valid);

  // Longest hand-off
  steps_c:          cover property (@(posedge clk_i) rst_ni && loop_active_i
                                    && (steps_q == count_t'(NumReq - 1)));
  bound_c:          cover property (@(posedge clk_i) rst_ni && bcast_i.valid
                                    && (age_q == count_t'(HandOff)));
`endif

`else
  // ==========================================================================
  // Simulation form
  // ==========================================================================
  // Mutual exclusion
  mutex_one_holder_a: assert property (@(posedge clk_i) disable iff (!rst_ni) mutex_one_holder)
  else $error("lock of bank %0d held by two requesters", BankId);

  mutex_take_a: assert property (@(posedge clk_i) disable iff (!rst_ni) take_grant |-> mutex_take)
  else $error("take granted lock %0d while it was taken", exec_q.lock);

  mutex_loop_a: assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i.valid |-> mutex_loop)
  else $error("advance granted lock %0d while it was held", grant_i.lock);

  mutex_release_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    release_ok |-> mutex_release)
  else $error("release of lock %0d by requester %0d, which does not hold it",
              rel_push_i.lock, rel_push_i.req_id);

  // Ticket order
  order_take_grant_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       take_grant |-> order_take_grant)
  else $error("take granted lock %0d with ticket %0d off serving", exec_q.lock, rsp_ticket);

  order_take_wait_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      take_wait |-> order_take_wait)
  else $error("take waits on lock %0d with ticket %0d", exec_q.lock, rsp_ticket);

  order_lookup_a: assert property (@(posedge clk_i) disable iff (!rst_ni) order_lookup)
  else $error("skip loop step of bank %0d without its lookup", BankId);

  order_cand_a: assert property (@(posedge clk_i) disable iff (!rst_ni) loop_q |-> order_cand)
  else $error("skip loop of lock %0d at ticket %0d, expected %0d",
              lookup_q.lock, lookup_q.ticket, loop_cand_q);

  order_grant_a: assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i.valid == step_grant)
  else $error("ticket %0d of lock %0d granted out of turn or not granted", loop_cand_q, step_lock);

  order_grant_id_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     grant_i.valid |-> order_grant)
  else $error("grant of lock %0d to requester %0d off the waiting ticket",
              grant_i.lock, grant_i.req_id);

  order_skip_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 (loop_q && !skip_ok) |-> ##1 bcast_i.valid)
  else $error("skip of ticket %0d of lock %0d, which was not canceled", cand_q, step_lock_q);

  order_final_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  step_final |-> ##1 order_final)
  else $error("broadcast of lock %0d missing or off serving %0d", step_lock_q, cand_q);

  order_bcast_a: assert property (@(posedge clk_i) disable iff (!rst_ni) bcast_i.valid |-> step_q)
  else $error("broadcast of lock %0d without a final loop step", bcast_i.lock);

  // Tickets served or canceled once
  tickets_issue_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    take_ok |-> tickets_issue)
  else $error("ticket %0d of lock %0d issued twice or out of order", rsp_ticket, exec_q.lock);

  tickets_take_grant_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         take_grant |-> tickets_take_grant)
  else $error("lock %0d granted by take with tickets still issued", exec_q.lock);

  tickets_grant_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    grant_i.valid |-> tickets_grant)
  else $error("ticket %0d of lock %0d granted but not waiting", grant_i.ticket, grant_i.lock);

  tickets_skip_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   step_skip |-> tickets_skip)
  else $error("skipped ticket %0d of lock %0d was not issued and canceled", loop_cand_q, step_lock);

  tickets_free_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   step_free |-> tickets_free)
  else $error("lock %0d freed with tickets still issued", step_lock);

  tickets_cancel_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     cancel_ok |-> tickets_cancel)
  else $error("cancel of ticket %0d of lock %0d, which was not waiting", rsp_ticket, exec_q.lock);

  // Hand-off
  handoff_acts_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   exec_advance |-> ##1 handoff_acts)
  else $error("advance of lock %0d acted against its check", exec_q.lock);

  handoff_force_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    force_check |-> handoff_force)
  else $error("force-advance of lock %0d answered %0s", exec_q.lock, cmd_rsp_next_i.status.name());

  handoff_steps_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    loop_active_i |-> handoff_steps)
  else $error("skip loop of lock %0d longer than %0d steps", loop_lock_i, NumReq);

  handoff_bound_a: assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> handoff_bound)
  else $error("no broadcast within %0d cycles of the advance of lock %0d", HandOff, open_lock_q);

  handoff_bcast_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    bcast_i.valid |-> handoff_bcast)
  else $error("broadcast of lock %0d without its advance", bcast_i.lock);

  handoff_busy_a: assert property (@(posedge clk_i) disable iff (!rst_ni) handoff_busy)
  else $error("bank %0d busy %0b against its advance", BankId, busy_i);

  // Invariants
  tickets_books_a: assert property (@(posedge clk_i) disable iff (!rst_ni) tickets_books)
  else $error("issued tickets of bank %0d do not match next and serving", BankId);

  inv_exec_a: assert property (@(posedge clk_i) disable iff (!rst_ni) inv_exec)
  else $error("bank %0d executes an event it did not accept", BankId);

  inv_loop_a: assert property (@(posedge clk_i) disable iff (!rst_ni) inv_loop)
  else $error("skip loop registers of bank %0d off the ghost", BankId);

  inv_window_a: assert property (@(posedge clk_i) disable iff (!rst_ni) inv_window)
  else $error("skip loop of bank %0d outside its ticket window", BankId);

  inv_open_a: assert property (@(posedge clk_i) disable iff (!rst_ni) inv_open)
  else $error("advance timing of bank %0d off the ghost", BankId);

  inv_busy_a: assert property (@(posedge clk_i) disable iff (!rst_ni) inv_busy)
  else $error("busy of bank %0d off the ghost loop", BankId);

  inv_step_a: assert property (@(posedge clk_i) disable iff (!rst_ni) inv_step)
  else $error("skip loop of bank %0d continued after its final step", BankId);

  inv_entries_a: assert property (@(posedge clk_i) disable iff (!rst_ni) inv_entries)
  else $error("lock table of bank %0d off the ghost", BankId);

  inv_waiters_a: assert property (@(posedge clk_i) disable iff (!rst_ni) inv_waiters)
  else $error("waiter table off the issued tickets of bank %0d", BankId);

  // Antecedents
  take_grant_c:    cover property (@(posedge clk_i) disable iff (!rst_ni) take_grant);
  take_wait_c:     cover property (@(posedge clk_i) disable iff (!rst_ni) take_wait);
  release_c:       cover property (@(posedge clk_i) disable iff (!rst_ni) release_ok);
  cancel_c:        cover property (@(posedge clk_i) disable iff (!rst_ni) cancel_ok);
  grant_c:         cover property (@(posedge clk_i) disable iff (!rst_ni) grant_i.valid);
  free_c:          cover property (@(posedge clk_i) disable iff (!rst_ni) step_free);
  skip_record_c:   cover property (@(posedge clk_i) disable iff (!rst_ni) step_skip && (|step_record));
  skip_canceled_c: cover property (@(posedge clk_i) disable iff (!rst_ni) step_skip && (|step_canceled));
  skip_reset_c:    cover property (@(posedge clk_i) disable iff (!rst_ni) step_skip && (|step_reset));
  force_acts_c:    cover property (@(posedge clk_i) disable iff (!rst_ni) force_ok);
  bound_c:         cover property (@(posedge clk_i) disable iff (!rst_ni)
                                   bcast_i.valid && (age_q == count_t'(HandOff)));
`endif

endmodule
