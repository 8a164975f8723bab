// ============================================================================
// sau_fabric.sv
// Fabric build top with one channel each way
// ============================================================================
module sau_fabric
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg       = SauFabricCfg,
  parameter type      req_t     = sau_req_t,
  parameter type      rsp_t     = sau_rsp_t,
  parameter type      fab_req_t = sau_fab_req_t,
  parameter type      fab_rsp_t = sau_fab_rsp_t
) (
  input logic                   clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input logic [Cfg.num_req-1:0] req_rst_ni,

  // Request channel
  input  logic     fab_req_valid_i,
  output logic     fab_req_ready_o,
  input  fab_req_t fab_req_i,

  // Response channel
  output logic     fab_rsp_valid_o,
  input  logic     fab_rsp_ready_i,
  output fab_rsp_t fab_rsp_o,

  // Drain handshake
  output logic [Cfg.num_req-1:0] drain_req_o,
  input  logic [Cfg.num_req-1:0] drain_ack_i,

  // Time base and interrupts
  input  logic                     frame_pulse_i,
  output logic [        TimeW-1:0] time_o,
  output logic [Cfg.num_cores-1:0] db_irq_o,
  output logic                     sup_irq_o,
  output logic                     starve_o,

  // APB
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [11:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  input  logic [ 2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic        pready_o,
  output logic        pslverr_o
);

  // ==========================================================================
  // Virtual ports and serving changes
  // ==========================================================================
  localparam int unsigned NumReq = Cfg.num_req;
  localparam int unsigned NumBanks = Cfg.num_lock_banks;

  logic       [  NumReq-1:0] port_valid;
  logic       [  NumReq-1:0] port_ready;
  req_t       [  NumReq-1:0] port_req;
  logic       [  NumReq-1:0] port_rsp_valid;
  rsp_t       [  NumReq-1:0] port_rsp;
  sau_grant_t [NumBanks-1:0] grant;
  logic       [NumBanks-1:0] advance_hold;

  // Now-serving messages replace the broadcast lanes in this build
  sau_bcast_t [NumBanks-1:0] bcast_unused;

  // ==========================================================================
  // Channel interface
  // ==========================================================================
  sau_fabric_if #(
    .Cfg      (Cfg),
    .req_t    (req_t),
    .rsp_t    (rsp_t),
    .fab_req_t(fab_req_t),
    .fab_rsp_t(fab_rsp_t)
  ) u_fabric_if (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_rst_ni      (req_rst_ni),
    .fab_req_valid_i (fab_req_valid_i),
    .fab_req_ready_o (fab_req_ready_o),
    .fab_req_i       (fab_req_i),
    .fab_rsp_valid_o (fab_rsp_valid_o),
    .fab_rsp_ready_i (fab_rsp_ready_i),
    .fab_rsp_o       (fab_rsp_o),
    .port_valid_o    (port_valid),
    .port_ready_i    (port_ready),
    .port_req_o      (port_req),
    .port_rsp_valid_i(port_rsp_valid),
    .port_rsp_i      (port_rsp),
    .grant_i         (grant),
    .advance_hold_o  (advance_hold)
  );

  // ==========================================================================
  // Core
  // ==========================================================================
  sau_core #(
    .Cfg  (Cfg),
    .req_t(req_t),
    .rsp_t(rsp_t)
  ) u_core (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_rst_ni    (req_rst_ni),
    .req_valid_i   (port_valid),
    .req_ready_o   (port_ready),
    .req_i         (port_req),
    .rsp_valid_o   (port_rsp_valid),
    .rsp_o         (port_rsp),
    .bcast_o       (bcast_unused),
    .grant_o       (grant),
    .advance_hold_i(advance_hold),
    .drain_req_o   (drain_req_o),
    .drain_ack_i   (drain_ack_i),
    .frame_pulse_i (frame_pulse_i),
    .time_o        (time_o),
    .db_irq_o      (db_irq_o),
    .sup_irq_o     (sup_irq_o),
    .starve_o      (starve_o),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .prdata_o      (prdata_o),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  if (!Cfg.fabric) begin : g_cfg_check
    $error("fabric build elaborated with a cluster configuration");
  end

  // An advance starts only with an empty message entry, so its grant always
  // finds room for the message.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    assert property (grant[b].valid |-> !advance_hold[b])
    else $error("lock bank %0d granted while its message entry was full", b);
  end

  for (genvar s = 0; s < NumReq; s++) begin : g_port_check
    assert property (port_valid[s] && !port_ready[s] && req_rst_ni[s] |=> port_valid[s])
    else $error("virtual port %0d withdrew a request it offered", s);
  end

  // --------------------------------------------------------------------------
  // Block and source resets
  // --------------------------------------------------------------------------
  localparam int unsigned Depth  = Cfg.fabric_table_depth;
  localparam int unsigned CountW = $clog2(Depth + 2);

  logic              running_q;
  logic [NumReq-1:0] source_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= 1'b0;
      source_reset_q <= '1;
    end else begin
      running_q      <= 1'b1;
      source_reset_q <= ~req_rst_ni;
    end
  end

  // Sampled while the block reset is asserted too
  assert property (@(posedge clk_i) disable iff (1'b0)
      !(rst_ni && running_q) |-> !fab_req_ready_o)
  else $error("request channel ready during the block reset or in its first cycle after");

  // --------------------------------------------------------------------------
  // Outstanding requests
  // --------------------------------------------------------------------------
  // A source in reset loses every entry except a response already on the
  // channel, which stays until it is taken.
  logic [NumReq-1:0]             stored;
  logic [NumReq-1:0]             presented;
  logic [NumReq-1:0]             answered;
  logic [NumReq-1:0]             outstanding;
  logic [NumReq-1:0][CountW-1:0] count_q;
  int unsigned                   total;

  always_comb begin
    total = 0;
    for (int unsigned s = 0; s < NumReq; s++) begin
      stored[s] = fab_req_valid_i && fab_req_ready_o && fab_req_i.source == SourceW'(s)
               && !source_reset_q[s];
      presented[s] = fab_rsp_valid_o && fab_rsp_o.kind == FAB_RSP
                  && fab_rsp_o.source == SourceW'(s);
      answered[s] = presented[s] && fab_rsp_ready_i;
      outstanding[s] = count_q[s] != '0;
      total += 32'(count_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumReq; s++) begin
        if (source_reset_q[s]) begin
          count_q[s] <= CountW'(presented[s] && !fab_rsp_ready_i);
        end else begin
          count_q[s] <= count_q[s] + CountW'(stored[s]) - CountW'(answered[s]);
        end
      end
    end
  end

  assert property (total <= Depth)
  else $error("%0d requests outstanding, the table holds %0d", total, Depth);

  assert property (running_q |-> fab_req_ready_o == (total < Depth))
  else $error("request channel ready %0b with %0d requests outstanding", fab_req_ready_o, total);

  assert property ((presented & ~outstanding) == '0)
  else $error("response for a source with no request outstanding: %h", presented & ~outstanding);

  assert property ((presented & source_reset_q) != '0 |-> $past(fab_rsp_valid_o && !fab_rsp_ready_i))
  else $error("response presented for a source in reset: %h", presented & source_reset_q);

  assert property (fab_rsp_valid_o && !fab_rsp_ready_i |=> fab_rsp_valid_o && $stable(fab_rsp_o))
  else $error("response channel changed before its transfer was taken");

  // --------------------------------------------------------------------------
  // Now-serving messages
  // --------------------------------------------------------------------------
  // An advance waits for its bank's message entry, so a message always
  // belongs to the last grant of its lock's bank.
  logic       [NumBanks-1:0] owed_q;
  sau_grant_t [NumBanks-1:0] last_grant_q;
  logic       [NumBanks-1:0] message;
  logic       [NumBanks-1:0] message_taken;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      message[b] = fab_rsp_valid_o && fab_rsp_o.kind == FAB_SERVING
                && (fab_rsp_o.rsp.data[LockIdW-1:0] & LockIdW'(NumBanks - 1)) == LockIdW'(b);
      message_taken[b] = message[b] && fab_rsp_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q       <= '0;
      last_grant_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (grant[b].valid) begin
          owed_q[b]       <= 1'b1;
          last_grant_q[b] <= grant[b];
        end else if (message_taken[b]) begin
          owed_q[b] <= 1'b0;
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_message_check
    assert property (message[b] |-> owed_q[b]
                                     && fab_rsp_o.source == SourceW'(last_grant_q[b].req_id)
                                     && fab_rsp_o.rsp.data[LockIdW-1:0] == last_grant_q[b].lock
                                     && fab_rsp_o.rsp.data[LockIdW+:TicketW] == last_grant_q[b].ticket)
    else $error("now-serving message of bank %0d without its grant", b);

    assert property (message[b] |-> fab_rsp_o.tag == '0 && fab_rsp_o.rsp.status == ST_OK
                                     && fab_rsp_o.rsp.data[DataW-1:LockIdW+TicketW] == '0)
    else $error("now-serving message of bank %0d with stray fields", b);
  end
`endif

endmodule
