// ============================================================================
// sau_resp.sv
// Response alignment, take-response upgrade and broadcast
// ============================================================================
module sau_resp
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg   = SauClusterCfg,
  parameter type      rsp_t = sau_rsp_t
) (
  input logic                   clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input logic [Cfg.num_req-1:0] in_reset_i,

  // Results
  input sau_result_t [                         Cfg.num_req-1:0] err_i,
  input sau_result_t [                  Cfg.num_lock_banks-1:0] lock_rsp_i,
  input sau_result_t                                            db_rsp_i,
  input sau_result_t [Cfg.num_mem_banks*Cfg.lanes_per_bank-1:0] lane_res_i,

  // Take-response upgrade
  input sau_wait_set_t [Cfg.num_lock_banks-1:0] wait_set_i,
  input sau_grant_t    [Cfg.num_lock_banks-1:0] grant_i,

  // Broadcast
  input sau_bcast_t [Cfg.num_lock_banks-1:0] bcast_i,

  // Ports
  output logic       [       Cfg.num_req-1:0] rsp_valid_o,
  output rsp_t       [       Cfg.num_req-1:0] rsp_o,
  output sau_bcast_t [Cfg.num_lock_banks-1:0] bcast_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NumReq = Cfg.num_req;
  localparam int unsigned NumBanks = Cfg.num_lock_banks;
  localparam int unsigned NumLanes = Cfg.num_mem_banks * Cfg.lanes_per_bank;

  function automatic sau_rsp_t gate_rsp(logic valid, sau_rsp_t rsp);
    return valid ? rsp : '0;
  endfunction

  // ==========================================================================
  // Broadcast lanes
  // ==========================================================================
  assign bcast_o = bcast_i;

  // ==========================================================================
  // Grants by requester
  // ==========================================================================
  logic [NumBanks-1:0][NumReq-1:0] grant_for;

  for (genvar b = 0; b < NumBanks; b++) begin : g_grant
    for (genvar p = 0; p < NumReq; p++) begin : g_req
      assign grant_for[b][p] = grant_i[b].valid && (grant_i[b].req_id == ReqIdW'(p));
    end
  end

  // ==========================================================================
  // Waiting takes
  // ==========================================================================
  // Each bank's wait-entry write is registered once for all ports, and a
  // port keeps only the bank that named it. The late bank decision then
  // reaches a few bits per port instead of the whole lock and ticket.
  logic [NumBanks-1:0][LockIdW-1:0] wait_lock_q;
  logic [NumBanks-1:0][TicketW-1:0] wait_ticket_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      wait_lock_q[b]   <= wait_set_i[b].lock;
      wait_ticket_q[b] <= wait_set_i[b].ticket;
    end
  end

  // ==========================================================================
  // Alignment lines
  // ==========================================================================
  // Cycle labels count from the acceptance cycle a. Each stage takes the
  // results of one acceptance cycle, and a requester has at most one of
  // those, so every merge below is an OR of gated inputs.
  for (genvar p = 0; p < NumReq; p++) begin : g_port
    logic                    err_valid_q;
    sau_rsp_t                err_rsp_q;
    logic     [NumBanks-1:0] take_bank_q;

    logic                    mid_valid_q;
    sau_rsp_t                mid_rsp_q;
    logic                    mid_take_q;
    logic     [ LockIdW-1:0] mid_lock_q;
    logic     [ TicketW-1:0] mid_ticket_q;

    logic                    out_valid_q;
    rsp_t                    out_rsp_q;

    // Reset state of the two previous cycles. A result that enters the line
    // late is dropped for a reset that began before it arrived, so the line
    // does not depend on every target killing its own work.
    logic     [         1:0] reset_seen_q;

    // ------------------------------------------------------------------------
    // Stage a + 1: error results and waiting takes
    // ------------------------------------------------------------------------
    logic                    err_valid_d;
    logic     [NumBanks-1:0] take_hit;
    logic     [NumBanks-1:0] take_bank_d;

    assign err_valid_d = err_i[p].valid && !in_reset_i[p];

    // A waiting take is recognized by its wait-entry write, which also gives
    // its lock. Matching grants on the result data alone would also mark a
    // release (data zero) or a cancel of the same requester and ticket.
    always_comb begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        take_hit[b] = wait_set_i[b].valid && (wait_set_i[b].req_id == ReqIdW'(p));
      end
    end

    assign take_bank_d = in_reset_i[p] ? '0 : take_hit;

    // ------------------------------------------------------------------------
    // Stage a + 2: lock-bank and doorbell results
    // ------------------------------------------------------------------------
    logic                    take_valid;
    logic     [ LockIdW-1:0] take_lock;
    logic     [ TicketW-1:0] take_ticket;
    logic     [NumBanks-1:0] lock_hit;
    logic                    db_hit;
    logic                    take_granted;
    logic                    mid_valid_d;
    sau_rsp_t                mid_rsp_d;

    // Waiting take
    always_comb begin
      take_lock   = '0;
      take_ticket = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (take_bank_q[b]) begin
          take_lock   = take_lock | wait_lock_q[b];
          take_ticket = take_ticket | wait_ticket_q[b];
        end
      end
    end

    assign take_valid = |take_bank_q;

    // Results
    assign db_hit = db_rsp_i.valid && (db_rsp_i.req_id == ReqIdW'(p));

    always_comb begin
      mid_rsp_d    = gate_rsp(err_valid_q, err_rsp_q) | gate_rsp(db_hit, db_rsp_i.rsp);
      take_granted = 1'b0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        lock_hit[b] = lock_rsp_i[b].valid && (lock_rsp_i[b].req_id == ReqIdW'(p));
        mid_rsp_d   = mid_rsp_d | gate_rsp(lock_hit[b], lock_rsp_i[b].rsp);
        if (grant_for[b][p]
            && (grant_i[b].lock == take_lock)
            && (grant_i[b].ticket == take_ticket)) begin
          take_granted = take_valid;
        end
      end
      mid_rsp_d.data[TakeGrantedBit] = mid_rsp_d.data[TakeGrantedBit] || take_granted;
    end

    assign mid_valid_d = (err_valid_q || db_hit || |lock_hit) && !in_reset_i[p] && !reset_seen_q[0];

    // ------------------------------------------------------------------------
    // Stage a + 3: lane results
    // ------------------------------------------------------------------------
    // A grant in this cycle is broadcast in the response cycle, so the take
    // is still marked granted here.
    logic     [NumLanes-1:0] lane_hit;
    logic                    mid_granted;
    logic                    out_valid_d;
    sau_rsp_t                out_rsp_d;

    always_comb begin
      out_rsp_d   = gate_rsp(mid_valid_q, mid_rsp_q);
      mid_granted = 1'b0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        lane_hit[l] = lane_res_i[l].valid && (lane_res_i[l].req_id == ReqIdW'(p));
        out_rsp_d   = out_rsp_d | gate_rsp(lane_hit[l], lane_res_i[l].rsp);
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (grant_for[b][p]
            && (grant_i[b].lock == mid_lock_q)
            && (grant_i[b].ticket == mid_ticket_q)) begin
          mid_granted = mid_take_q;
        end
      end
      out_rsp_d.data[TakeGrantedBit] = out_rsp_d.data[TakeGrantedBit] || mid_granted;
    end

    assign out_valid_d = (mid_valid_q || |lane_hit) && !in_reset_i[p] && !(|reset_seen_q);

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_valid_q  <= 1'b0;
        take_bank_q  <= '0;
        mid_valid_q  <= 1'b0;
        mid_take_q   <= 1'b0;
        out_valid_q  <= 1'b0;
        reset_seen_q <= '1;
      end else begin
        err_valid_q  <= err_valid_d;
        take_bank_q  <= take_bank_d;
        mid_valid_q  <= mid_valid_d;
        mid_take_q   <= take_valid && mid_valid_d;
        out_valid_q  <= out_valid_d;
        reset_seen_q <= {reset_seen_q[0], in_reset_i[p]};
      end
    end

    // Result fields are read only under their valid bit and are not reset.
    always_ff @(posedge clk_i) begin
      if (err_valid_d) begin
        err_rsp_q <= err_i[p].rsp;
      end
      if (mid_valid_d) begin
        mid_rsp_q    <= mid_rsp_d;
        mid_lock_q   <= take_lock;
        mid_ticket_q <= take_ticket;
      end
      if (out_valid_d) begin
        out_rsp_q <= rsp_t'(out_rsp_d);
      end
    end

    // The response register is loaded in a + 3, before the requester's reset
    // state of the response cycle is known, so the valid is gated here.
    assign rsp_valid_o[p] = out_valid_q && !in_reset_i[p];
    assign rsp_o[p]       = out_rsp_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Each bit flags one port.
  logic [NumReq-1:0] bad_mid;
  logic [NumReq-1:0] bad_out;
  logic [NumReq-1:0] bad_take;
  logic [NumReq-1:0] bad_take_rsp;
  logic [NumReq-1:0] bad_err_id;
  logic [NumReq-1:0] bad_grant;

  for (genvar p = 0; p < NumReq; p++) begin : g_port_check
    logic [NumBanks-1:0] grants;

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign grants[b] = grant_for[b][p];
    end

    assign bad_mid[p] = !$onehot0({g_port[p].err_valid_q, g_port[p].db_hit, g_port[p].lock_hit});
    assign bad_out[p] = !$onehot0({g_port[p].mid_valid_q, g_port[p].lane_hit});
    assign bad_take[p] = !$onehot0(g_port[p].take_hit);
    assign bad_grant[p] = !$onehot0(grants);
    assign bad_err_id[p] = err_i[p].valid && (err_i[p].req_id != ReqIdW'(p));

    // A waiting take is answered by its bank in the next cycle, not yet
    // marked granted.
    assign bad_take_rsp[p] = g_port[p].take_valid
                          && (!(|g_port[p].lock_hit)
                           || (g_port[p].mid_rsp_d.status != ST_OK)
                           || (g_port[p].mid_rsp_d.data[TicketW-1:0] != g_port[p].take_ticket)
                           || (g_port[p].mid_rsp_d.data[DataW-1:TakeGrantedBit+1] != '0));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_mid == '0)
  else $error("two results for one port in stage a + 2: %h", bad_mid);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_out == '0)
  else $error("two results for one port in stage a + 3: %h", bad_out);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_take == '0)
  else $error("two waiting takes for one port: %h", bad_take);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_grant == '0)
  else $error("requester granted by two banks in one cycle: %h", bad_grant);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_err_id == '0)
  else $error("error result on the port of another requester: %h", bad_err_id);

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_take_rsp == '0)
  else $error("waiting take without its take response: %h", bad_take_rsp);
`endif

endmodule
