// ============================================================================
// sau_lock_bank.sv
// Lock table, ticket events and skip loop
// ============================================================================
module sau_lock_bank
  import sau_pkg::*;
#(
  parameter sau_cfg_t    Cfg    = SauClusterCfg,
  parameter int unsigned BankId = 0
) (
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic clk_i,
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Accepted event
  input  sau_lock_evt_t                   evt_i,
  output logic                            busy_o,
  input  logic          [Cfg.num_req-1:0] in_reset_i,
  input  logic          [     StampW-1:0] stamp_i,

  // Results
  output sau_result_t   rsp_o,
  output sau_cmd_rsp_t  cmd_rsp_o,
  output sau_grant_t    grant_o,
  output sau_bcast_t    bcast_o,
  output sau_rel_push_t rel_push_o,
  output sau_rel_push_t rel_drop_o,

  // Waiter table
  input  sau_wait_entry_t  [Cfg.num_req-1:0] wait_entry_i,
  input  sau_cancel_rec_t  [Cfg.num_req-1:0] cancel_rec_i,
  output sau_wait_set_t                      wait_set_o,
  output sau_wait_cancel_t                   wait_cancel_o,
  output sau_lookup_t                        lookup_o,
  input  sau_lookup_hit_t                    lookup_i,
  output logic                               consume_o,

  // Lock table for the fairness monitor
  output sau_lock_entry_t [Cfg.num_locks/Cfg.num_lock_banks-1:0] lock_table_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NumReq = Cfg.num_req;
  localparam int unsigned NumBanks = Cfg.num_lock_banks;
  localparam int unsigned BankSelW = $clog2(NumBanks);
  localparam int unsigned NumEntries = Cfg.num_locks / NumBanks;
  localparam int unsigned IndexW = (NumEntries > 1) ? $clog2(NumEntries) : 1;

  // The entry index is decoded in two groups of bits, low and high.
  localparam int unsigned LowW = IndexW / 2;
  localparam int unsigned NumLow = 1 << LowW;
  localparam int unsigned NumHigh = 1 << (IndexW - LowW);

  // The requester is decoded the same way.
  localparam int unsigned ReqLowW = ReqIdW / 2;
  localparam int unsigned NumReqLow = 1 << ReqLowW;
  localparam int unsigned NumReqHigh = (NumReq + NumReqLow - 1) / NumReqLow;

  // Counters wrap at ticket_bits and the bits above stay zero.
  localparam logic [TicketW-1:0] TicketMask = TicketW'((1 << Cfg.ticket_bits) - 1);

  typedef logic [IndexW-1:0] index_t;

  function automatic logic [TicketW-1:0] ticket_inc(logic [TicketW-1:0] value);
    return (value + TicketW'(1'b1)) & TicketMask;
  endfunction

  function automatic index_t lock_index(logic [LockIdW-1:0] lock);
    return index_t'(lock >> BankSelW);
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  sau_lock_entry_t [NumEntries-1:0] table_q;

  // The release-queue slot travels with the event for the drain unit only.
  /* verilator lint_off UNUSEDSIGNAL */
  sau_lock_evt_t                    evt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             busy_q;
  logic                             busy_d;

  // One-hot selects of the executing event, decoded on acceptance
  logic            [    NumLow-1:0] exec_low_q;
  logic            [    NumLow-1:0] exec_low_d;
  logic            [   NumHigh-1:0] exec_high_q;
  logic            [   NumHigh-1:0] exec_high_d;
  logic            [NumEntries-1:0] exec_sel;
  logic            [ NumReqLow-1:0] req_low_q;
  logic            [ NumReqLow-1:0] req_low_d;
  logic            [NumReqHigh-1:0] req_high_q;
  logic            [NumReqHigh-1:0] req_high_d;
  logic            [    NumReq-1:0] req_sel;

  // Skip loop: the candidate ticket and the lock's next value are kept in
  // registers so each step is one compare against the lookup answer.
  logic                             loop_active_q;
  logic            [   LockIdW-1:0] loop_lock_q;
  logic            [NumEntries-1:0] loop_sel_q;
  logic            [   TicketW-1:0] loop_cand_q;
  logic            [   TicketW-1:0] loop_next_q;
  logic                             loop_active_d;
  logic            [   TicketW-1:0] loop_cand_d;
  logic                             loop_start;

  sau_result_t                      rsp_q;
  sau_result_t                      rsp_d;
  sau_cmd_rsp_t                     cmd_rsp_q;
  sau_cmd_rsp_t                     cmd_rsp_d;
  sau_bcast_t                       bcast_q;
  sau_bcast_t                       bcast_d;

  logic            [NumEntries-1:0] write_en;
  sau_lock_entry_t                  write_entry;

  // ==========================================================================
  // Event register
  // ==========================================================================
  // Table entry and requester are read in the execute cycle through one-hot
  // selects. The event comes late from the bank arbitration, so the entry
  // index and the requester are only decoded in two groups of bits here, and
  // the groups are combined in the execute cycle.
  always_comb begin
    exec_low_d  = '0;
    exec_high_d = '0;
    req_low_d   = '0;
    req_high_d  = '0;
    for (int unsigned i = 0; i < NumLow; i++) begin
      exec_low_d[i] = (32'(lock_index(evt_i.lock)) & (NumLow - 1)) == i;
    end
    for (int unsigned i = 0; i < NumHigh; i++) begin
      exec_high_d[i] = (32'(lock_index(evt_i.lock)) >> LowW) == i;
    end
    for (int unsigned i = 0; i < NumReqLow; i++) begin
      req_low_d[i] = (32'(evt_i.req_id) & (NumReqLow - 1)) == i;
    end
    for (int unsigned i = 0; i < NumReqHigh; i++) begin
      req_high_d[i] = (32'(evt_i.req_id) >> ReqLowW) == i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q       <= '0;
      exec_low_q  <= '0;
      exec_high_q <= '0;
      req_low_q   <= '0;
      req_high_q  <= '0;
    end else begin
      evt_q       <= evt_i;
      exec_low_q  <= exec_low_d;
      exec_high_q <= exec_high_d;
      req_low_q   <= req_low_d;
      req_high_q  <= req_high_d;
    end
  end

  // ==========================================================================
  // Execute operands
  // ==========================================================================
  sau_lock_entry_t               exec_entry;
  sau_wait_entry_t               req_wait;
  logic                          req_record_canceled;
  logic            [LockIdW-1:0] req_record_lock;
  logic                          req_in_reset;
  logic                          port_event;
  logic                          exec_valid;
  logic                          is_owner;

  for (genvar e = 0; e < NumEntries; e++) begin : g_exec_sel
    assign exec_sel[e] = exec_low_q[e%NumLow] && exec_high_q[e/NumLow];
  end

  for (genvar r = 0; r < NumReq; r++) begin : g_req_sel
    assign req_sel[r] = req_low_q[r%NumReqLow] && req_high_q[r/NumReqLow];
  end

  always_comb begin
    exec_entry = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      exec_entry = exec_entry | (table_q[e] & {$bits(sau_lock_entry_t) {exec_sel[e]}});
    end
  end

  // Supervisor commands, whose req_id can lie past the last requester, have
  // no requester select and read zero.
  always_comb begin
    req_wait            = '0;
    req_record_canceled = 1'b0;
    req_record_lock     = '0;
    req_in_reset        = 1'b0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      req_wait            = req_wait | (wait_entry_i[r] & {$bits(sau_wait_entry_t) {req_sel[r]}});
      req_record_canceled = req_record_canceled | (cancel_rec_i[r].canceled && req_sel[r]);
      req_record_lock     = req_record_lock | (cancel_rec_i[r].lock & {LockIdW{req_sel[r]}});
      req_in_reset        = req_in_reset | (in_reset_i[r] && req_sel[r]);
    end
  end

  assign port_event = evt_q.kind inside {EV_TAKE, EV_RELEASE, EV_CANCEL};
  assign exec_valid = evt_q.valid && !(port_event && req_in_reset);
  assign is_owner   = (exec_entry.state != LOCK_FREE) && (exec_entry.owner == evt_q.req_id);

  // ==========================================================================
  // Event checks
  // ==========================================================================
  logic take_wait_busy;
  logic take_cancel_pending;
  logic take_ok;
  logic take_granted;
  logic release_ok;
  logic cancel_ok;
  logic complete_acts;
  logic force_acts;

  assign take_wait_busy = req_wait.state != WAIT_FREE;
  assign take_cancel_pending = req_record_canceled && (req_record_lock == evt_q.lock);
  assign take_ok = !take_wait_busy && !is_owner && !take_cancel_pending;
  assign take_granted = take_ok && (exec_entry.state == LOCK_FREE);

  assign release_ok = (exec_entry.state == LOCK_HELD) && (exec_entry.owner == evt_q.req_id);

  assign cancel_ok = (req_wait.state == WAIT_WAITING) && (req_wait.lock == evt_q.lock);

  assign complete_acts = (exec_entry.state == LOCK_RELEASING)
                      && (exec_entry.owner == evt_q.req_id)
                      && (exec_entry.serving == evt_q.ticket);

  assign force_acts = (exec_entry.state inside {LOCK_HELD, LOCK_RELEASING})
                   && (exec_entry.serving == evt_q.ticket);

  // ==========================================================================
  // Execute
  // ==========================================================================
  sau_lock_entry_t exec_write;
  logic            exec_write_en;

  always_comb begin
    exec_write    = exec_entry;
    exec_write_en = 1'b0;
    loop_start    = 1'b0;
    rsp_d         = '0;
    cmd_rsp_d     = '0;
    wait_set_o    = '0;
    wait_cancel_o = '0;
    rel_push_o    = '0;
    rel_drop_o    = '0;

    rsp_d.req_id  = evt_q.req_id;

    if (exec_valid) begin
      case (evt_q.kind)
        EV_TAKE: begin
          rsp_d.valid = 1'b1;
          if (take_wait_busy) begin
            rsp_d.rsp.status = ST_WAIT_BUSY;
          end else if (is_owner) begin
            rsp_d.rsp.status = ST_OWN_LOCK;
          end else if (take_cancel_pending) begin
            rsp_d.rsp.status = ST_CANCEL_PENDING;
          end else begin
            rsp_d.rsp.status               = ST_OK;
            rsp_d.rsp.data[TicketW-1:0]    = exec_entry.next;
            rsp_d.rsp.data[TakeGrantedBit] = take_granted;
            exec_write_en                  = 1'b1;
            exec_write.next                = ticket_inc(exec_entry.next);
            if (take_granted) begin
              exec_write.state      = LOCK_HELD;
              exec_write.owner      = evt_q.req_id;
              exec_write.hold_start = stamp_i;
            end else begin
              wait_set_o.valid  = 1'b1;
              wait_set_o.req_id = evt_q.req_id;
              wait_set_o.lock   = evt_q.lock;
              wait_set_o.ticket = exec_entry.next;
            end
          end
        end

        EV_RELEASE: begin
          rsp_d.valid = 1'b1;
          if (release_ok) begin
            rsp_d.rsp.status  = ST_OK;
            exec_write_en     = 1'b1;
            exec_write.state  = LOCK_RELEASING;
            rel_push_o.valid  = 1'b1;
            rel_push_o.req_id = evt_q.req_id;
            rel_push_o.lock   = evt_q.lock;
            rel_push_o.ticket = exec_entry.serving;
          end else if (exec_entry.state == LOCK_HELD) begin
            rsp_d.rsp.status = ST_NOT_OWNER;
          end else begin
            rsp_d.rsp.status = ST_NOT_HELD;
          end
        end

        EV_CANCEL: begin
          rsp_d.valid = 1'b1;
          if (cancel_ok) begin
            rsp_d.rsp.status            = ST_OK;
            rsp_d.rsp.data[TicketW-1:0] = req_wait.ticket;
            wait_cancel_o.valid         = 1'b1;
            wait_cancel_o.req_id        = evt_q.req_id;
          end else begin
            rsp_d.rsp.status = ST_NO_WAIT;
          end
        end

        EV_COMPLETE: begin
          loop_start = complete_acts;
        end

        EV_FORCE: begin
          cmd_rsp_d.valid  = 1'b1;
          cmd_rsp_d.entry  = exec_entry;
          cmd_rsp_d.status = force_acts ? ST_OK : ST_STALE;
          loop_start       = force_acts;
          if (force_acts) begin
            exec_write_en    = 1'b1;
            exec_write.state = LOCK_RELEASING;
            exec_write.owner = '0;
          end

          // Overtaken release leaves its queue
          if (force_acts && (exec_entry.state == LOCK_RELEASING)) begin
            rel_drop_o.valid  = 1'b1;
            rel_drop_o.req_id = exec_entry.owner;
            rel_drop_o.lock   = evt_q.lock;
            rel_drop_o.ticket = exec_entry.serving;
          end
        end

        EV_INSPECT: begin
          cmd_rsp_d.valid  = 1'b1;
          cmd_rsp_d.entry  = exec_entry;
          cmd_rsp_d.status = ST_OK;
        end

        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Skip loop
  // ==========================================================================
  // The waiter answers each lookup in the following cycle from registers, so
  // the bank asks for the next step's ticket. The first lookup goes out with
  // the advance in its check cycle, and later ones with each step. The first
  // is formed from the event's ticket, which equals serving whenever the
  // advance acts, to keep the table read out of the lookup.
  logic            [TicketW-1:0] lookup_base;
  logic                          step_free;
  logic                          step_grant;
  logic                          step_final;
  sau_lock_entry_t               loop_entry;
  sau_lock_entry_t               loop_write;

  assign lookup_base     = loop_active_q ? loop_cand_q : evt_q.ticket;

  assign lookup_o.valid  = busy_q;
  assign lookup_o.lock   = loop_active_q ? loop_lock_q : evt_q.lock;
  assign lookup_o.ticket = ticket_inc(lookup_base);

  assign step_free       = loop_cand_q == loop_next_q;
  assign step_grant      = !step_free && lookup_i.live;
  assign step_final      = step_free || step_grant;

  assign consume_o       = loop_active_q && !step_free && lookup_i.hit;

  always_comb begin
    loop_entry = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      loop_entry = loop_entry | (table_q[e] & {$bits(sau_lock_entry_t) {loop_sel_q[e]}});
    end
  end

  always_comb begin
    loop_write         = loop_entry;
    loop_write.serving = loop_cand_q;
    loop_write.state   = LOCK_FREE;
    loop_write.owner   = '0;
    if (step_grant) begin
      loop_write.state      = LOCK_HELD;
      loop_write.owner      = lookup_i.req_id;
      loop_write.hold_start = stamp_i;
    end
  end

  always_comb begin
    grant_o        = '0;
    grant_o.valid  = loop_active_q && step_grant;
    grant_o.req_id = lookup_i.req_id;
    grant_o.lock   = loop_lock_q;
    grant_o.ticket = loop_cand_q;
  end

  always_comb begin
    bcast_d         = '0;
    bcast_d.valid   = loop_active_q && step_final;
    bcast_d.lock    = loop_lock_q;
    bcast_d.serving = loop_cand_q;
  end

  always_comb begin
    loop_active_d = loop_active_q;
    loop_cand_d   = loop_cand_q;
    if (loop_start) begin
      loop_active_d = 1'b1;
      loop_cand_d   = lookup_o.ticket;
    end else if (loop_active_q) begin
      loop_active_d = !step_final;
      loop_cand_d   = lookup_o.ticket;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_active_q <= 1'b0;
      loop_lock_q   <= '0;
      loop_sel_q    <= '0;
      loop_cand_q   <= '0;
      loop_next_q   <= '0;
    end else begin
      loop_active_q <= loop_active_d;
      loop_cand_q   <= loop_cand_d;
      if (loop_start) begin
        loop_lock_q <= evt_q.lock;
        loop_sel_q  <= exec_sel;
        loop_next_q <= exec_entry.next;
      end
    end
  end

  // ==========================================================================
  // Busy
  // ==========================================================================
  // Every advance raises busy for the cycle after its acceptance, before its
  // check is known, so busy_q is set from evt_i.
  assign busy_d = (evt_i.valid && (evt_i.kind inside {EV_COMPLETE, EV_FORCE}))
               || loop_start
               || (loop_active_q && !step_final);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
    end
  end

  assign busy_o       = busy_q;
  assign lock_table_o = table_q;

  // ==========================================================================
  // Lock table
  // ==========================================================================
  // The loop runs only while the bank takes no event, so the two writers
  // never meet and the loop register alone picks the writer.
  assign write_entry  = loop_active_q ? loop_write : exec_write;

  for (genvar e = 0; e < NumEntries; e++) begin : g_table
    assign write_en[e] = loop_active_q ? (step_final && loop_sel_q[e])
                                       : (exec_write_en && exec_sel[e]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q[e] <= '0;
      end else if (write_en[e]) begin
        table_q[e] <= write_entry;
      end
    end
  end

  // ==========================================================================
  // Result registers
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q     <= '0;
      cmd_rsp_q <= '0;
      bcast_q   <= '0;
    end else begin
      rsp_q     <= rsp_d;
      cmd_rsp_q <= cmd_rsp_d;
      bcast_q   <= bcast_d;
    end
  end

  assign rsp_o     = rsp_q;
  assign cmd_rsp_o = cmd_rsp_q;
  assign bcast_o   = bcast_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Busy bank takes no event
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> !evt_i.valid)
  else $error("event offered to busy lock bank %0d", BankId);

  // Event names a lock of this bank
  if (NumBanks > 1) begin : g_bank_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     evt_i.valid |-> (evt_i.lock[BankSelW-1:0] == BankSelW'(BankId)))
    else $error("lock of another bank in lock bank %0d", BankId);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   evt_i.valid |-> (32'(evt_i.lock) < Cfg.num_locks))
  else $error("lock out of range in lock bank %0d", BankId);

  // Loop and execute never overlap
  assert property (@(posedge clk_i) disable iff (!rst_ni) loop_active_q |-> !evt_q.valid)
  else $error("event executed during skip loop");

  // A step short of next always finds the ticket
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (loop_active_q && !step_free) |-> lookup_i.hit)
  else $error("skip loop found no holder of ticket %0d", loop_cand_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (loop_active_q && step_free) |-> !lookup_i.hit)
  else $error("ticket equal to next found in waiter table");

  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_i.live |-> lookup_i.hit)
  else $error("live lookup answer without hit");

  // Loop ends within one step per requester
  int unsigned loop_steps;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_steps <= 0;
    end else if (loop_active_q) begin
      loop_steps <= step_final ? 0 : loop_steps + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) loop_active_q |-> (loop_steps < NumReq))
  else $error("skip loop longer than the requester count");

  assert property (@(posedge clk_i) disable iff (!rst_ni) loop_active_q |-> busy_o)
  else $error("skip loop runs while bank is not busy");

  // Lock entry invariants
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry_check
    logic [TicketW-1:0] outstanding;
    assign outstanding = (table_q[entry].next - table_q[entry].serving) & TicketMask;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     table_q[entry].state inside {LOCK_FREE, LOCK_HELD, LOCK_RELEASING})
    else $error("lock entry %0d in unknown state", entry);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (table_q[entry].state == LOCK_FREE)
                     |-> (table_q[entry].owner == '0)
                      && (table_q[entry].serving == table_q[entry].next))
    else $error("free lock entry %0d keeps owner or tickets", entry);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (table_q[entry].state != LOCK_FREE)
                     |-> (outstanding != '0) && (outstanding <= TicketW'(NumReq)))
    else $error("serving of lock entry %0d passed next", entry);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (table_q[entry].next & ~TicketMask) == '0
                     && (table_q[entry].serving & ~TicketMask) == '0)
    else $error("ticket of lock entry %0d past ticket_bits", entry);
  end
`endif

endmodule
