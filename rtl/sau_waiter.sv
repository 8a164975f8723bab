// ============================================================================
// sau_waiter.sv
// Wait entries, canceled records and lookup ports
// ============================================================================
module sau_waiter
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg = SauClusterCfg
) (
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic                   clk_i,
  input logic                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input logic [Cfg.num_req-1:0] in_reset_i,

  // Registered tables
  output sau_wait_entry_t [Cfg.num_req-1:0] wait_entry_o,
  output sau_cancel_rec_t [Cfg.num_req-1:0] cancel_rec_o,

  // Write commands from the lock banks
  input sau_wait_set_t    [Cfg.num_lock_banks-1:0] wait_set_i,
  input sau_wait_cancel_t [Cfg.num_lock_banks-1:0] wait_cancel_i,

  // Skip-loop lookup ports
  input  sau_lookup_t     [Cfg.num_lock_banks-1:0] lookup_i,
  output sau_lookup_hit_t [Cfg.num_lock_banks-1:0] lookup_o,
  input  logic            [Cfg.num_lock_banks-1:0] consume_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NumReq = Cfg.num_req;
  localparam int unsigned NumBanks = Cfg.num_lock_banks;

  // ==========================================================================
  // State
  // ==========================================================================
  sau_wait_entry_t [NumReq-1:0] entry_q;
  sau_cancel_rec_t [NumReq-1:0] record_q;

  assign wait_entry_o = entry_q;
  assign cancel_rec_o = record_q;

  // ==========================================================================
  // Lookup
  // ==========================================================================
  // A lookup names the ticket of the bank's next loop step, and its answer
  // is registered for that step. While a loop runs, the looked-up lock sees
  // no set or cancel, and a consume or another bank's write never reaches
  // the holder of the next ticket. The one change left is a requester reset,
  // which moves a waiting entry into the record or marks it canceled, and it
  // is followed here.
  logic [NumBanks-1:0][NumReq-1:0] entry_hit_q;
  logic [NumBanks-1:0][NumReq-1:0] record_hit_q;
  logic [NumBanks-1:0][NumReq-1:0] waiting_q;
  logic [NumBanks-1:0][NumReq-1:0] entry_hit_d;
  logic [NumBanks-1:0][NumReq-1:0] record_hit_d;
  logic [NumBanks-1:0][NumReq-1:0] waiting_d;
  logic [NumBanks-1:0][NumReq-1:0] holder;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_lookup
    for (genvar r = 0; r < NumReq; r++) begin : g_req
      logic entry_on;
      logic record_on;
      logic to_record;

      assign entry_on = lookup_i[bank].valid
                     && (entry_q[r].state != WAIT_FREE)
                     && (entry_q[r].lock == lookup_i[bank].lock)
                     && (entry_q[r].ticket == lookup_i[bank].ticket);

      assign record_on = lookup_i[bank].valid
                      && record_q[r].canceled
                      && (record_q[r].lock == lookup_i[bank].lock)
                      && (record_q[r].ticket == lookup_i[bank].ticket);

      assign to_record = in_reset_i[r]
                      && (entry_q[r].state == WAIT_WAITING)
                      && !record_q[r].canceled;

      assign entry_hit_d[bank][r] = entry_on && !to_record;
      assign record_hit_d[bank][r] = record_on || (entry_on && to_record);
      assign waiting_d[bank][r] = entry_on && (entry_q[r].state == WAIT_WAITING) && !in_reset_i[r];
    end

    assign holder[bank] = entry_hit_q[bank] | record_hit_q[bank];

    // Tickets are unique per lock, so at most one requester matches and the
    // index can be formed by OR.
    always_comb begin
      lookup_o[bank]      = '0;
      lookup_o[bank].hit  = |holder[bank];
      lookup_o[bank].live = |(waiting_q[bank] & ~in_reset_i);
      for (int unsigned r = 0; r < NumReq; r++) begin
        if (holder[bank][r]) begin
          lookup_o[bank].req_id = lookup_o[bank].req_id | ReqIdW'(r);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_hit_q  <= '0;
      record_hit_q <= '0;
      waiting_q    <= '0;
    end else begin
      entry_hit_q  <= entry_hit_d;
      record_hit_q <= record_hit_d;
      waiting_q    <= waiting_d;
    end
  end

  // ==========================================================================
  // Entry and record updates
  // ==========================================================================
  logic          [NumReq-1:0]               entry_consume;
  logic          [NumReq-1:0]               record_consume;
  logic          [NumReq-1:0]               set_hit;
  logic          [NumReq-1:0]               cancel_hit;
  logic          [NumReq-1:0]               reset_cancel;
  logic          [NumReq-1:0]               do_cancel;
  logic          [NumReq-1:0][NumBanks-1:0] set_by_bank;
  logic          [NumReq-1:0][NumBanks-1:0] cancel_by_bank;
  logic          [NumReq-1:0][NumBanks-1:0] consume_by_bank;
  sau_wait_set_t [NumReq-1:0]               set_cmd;

  for (genvar r = 0; r < NumReq; r++) begin : g_update
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      assign set_by_bank[r][bank] = wait_set_i[bank].valid
                                 && (wait_set_i[bank].req_id == ReqIdW'(unsigned'(r)));
      assign cancel_by_bank[r][bank] = wait_cancel_i[bank].valid
                                    && (wait_cancel_i[bank].req_id == ReqIdW'(unsigned'(r)));
      assign consume_by_bank[r][bank] = consume_i[bank] && entry_hit_q[bank][r];
    end

    always_comb begin
      record_consume[r] = 1'b0;
      set_cmd[r]        = '0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        record_consume[r] = record_consume[r] || (consume_i[bank] && record_hit_q[bank][r]);
        if (set_by_bank[r][bank]) begin
          set_cmd[r] = wait_set_i[bank];
        end
      end
    end

    assign entry_consume[r] = |consume_by_bank[r];
    assign set_hit[r] = |set_by_bank[r];
    assign cancel_hit[r] = |cancel_by_bank[r];

    // A requester in reset loses its wait unless a skip loop takes the entry
    // in the same cycle.
    assign reset_cancel[r] = in_reset_i[r]
                          && (entry_q[r].state == WAIT_WAITING)
                          && !entry_consume[r];
    assign do_cancel[r] = cancel_hit[r] || reset_cancel[r];

    // The record choice uses the record as it stood at the start of the
    // cycle, even when a loop frees it in this cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[r]  <= '0;
        record_q[r] <= '0;
      end else begin
        if (entry_consume[r]) begin
          entry_q[r] <= '0;
        end else if (set_hit[r]) begin
          entry_q[r].state  <= WAIT_WAITING;
          entry_q[r].lock   <= set_cmd[r].lock;
          entry_q[r].ticket <= set_cmd[r].ticket;
        end else if (do_cancel[r]) begin
          if (record_q[r].canceled) begin
            entry_q[r].state <= WAIT_CANCELED;
          end else begin
            entry_q[r] <= '0;
          end
        end

        if (record_consume[r]) begin
          record_q[r] <= '0;
        end else if (do_cancel[r] && !record_q[r].canceled) begin
          record_q[r].canceled <= 1'b1;
          record_q[r].lock     <= entry_q[r].lock;
          record_q[r].ticket   <= entry_q[r].ticket;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_lookup_check
    // One holder per lock and ticket
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {entry_hit_q[bank], record_hit_q[bank]}
    ))
    else $error("lookup of bank %0d hit more than one entry or record", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) consume_i[bank] |-> lookup_o[bank].hit)
    else $error("bank %0d consumed without a hit", bank);
  end

  for (genvar r = 0; r < NumReq; r++) begin : g_req_check
    // One writer per entry
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {set_by_bank[r], cancel_by_bank[r], consume_by_bank[r]}
    ))
    else $error("two writers of the wait entry of requester %0d", r);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     set_hit[r] |-> (entry_q[r].state == WAIT_FREE) && !in_reset_i[r])
    else $error("wait set of requester %0d on a busy entry", r);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     cancel_hit[r] |-> (entry_q[r].state == WAIT_WAITING) && !in_reset_i[r])
    else $error("cancel of requester %0d without a wait", r);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     entry_q[r].state inside {WAIT_FREE, WAIT_WAITING, WAIT_CANCELED})
    else $error("wait entry of requester %0d in unknown state", r);

    // A requester in reset keeps no live wait
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (in_reset_i[r] && (entry_q[r].state == WAIT_WAITING))
                     |=> (entry_q[r].state != WAIT_WAITING))
    else $error("requester %0d kept its wait through reset", r);

    // Entry and record of one requester never name the same lock
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ((entry_q[r].state != WAIT_FREE) && record_q[r].canceled)
                     |-> (entry_q[r].lock != record_q[r].lock))
    else $error("wait entry and record of requester %0d on one lock", r);
  end
`endif

endmodule
