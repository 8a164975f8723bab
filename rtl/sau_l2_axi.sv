// ============================================================================
// sau_l2_axi.sv
// Shared L2 AXI4 master and write-back buffers
// ============================================================================
module sau_l2_axi
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg = L2FullCfg,

  localparam int unsigned NumBanks  = Cfg.num_banks,
  localparam int unsigned Trackers  = Cfg.trackers,
  localparam int unsigned WbBuffers = Cfg.wb_buffers,
  localparam int unsigned NumSlots  = NumBanks * WbBuffers,
  localparam int unsigned SlotW     = (NumSlots > 1) ? $clog2(NumSlots) : 1
) (
  input logic clk_i,
  // The reset also drives RREADY and BREADY, and assertions sample it.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Banks
  input  sau_l2_fill_req_t  [NumBanks-1:0] fill_req_i,
  output logic              [NumBanks-1:0] fill_req_ready_o,
  output sau_l2_fill_beat_t [NumBanks-1:0] fill_beat_o,
  input  sau_l2_wb_t        [NumBanks-1:0] wb_i,
  output sau_l2_wb_done_t   [NumBanks-1:0] wb_done_o,
  output sau_l2_bus_err_t   [         1:0] bus_err_o,

  // Write address
  output logic [  AxiIdW-1:0] m_axi_awid_o,
  output logic [AxiAddrW-1:0] m_axi_awaddr_o,
  output logic [         7:0] m_axi_awlen_o,
  output logic [         2:0] m_axi_awsize_o,
  output logic [         1:0] m_axi_awburst_o,
  output logic                m_axi_awlock_o,
  output logic [         3:0] m_axi_awcache_o,
  output logic [         2:0] m_axi_awprot_o,
  output logic [         3:0] m_axi_awqos_o,
  output logic                m_axi_awvalid_o,
  input  logic                m_axi_awready_i,

  // Write data
  output logic [  AxiDataW-1:0] m_axi_wdata_o,
  output logic [AxiDataW/8-1:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,

  // Write response
  input  logic [AxiIdW-1:0] m_axi_bid_i,
  input  logic [       1:0] m_axi_bresp_i,
  input  logic              m_axi_bvalid_i,
  output logic              m_axi_bready_o,

  // Read address
  output logic [  AxiIdW-1:0] m_axi_arid_o,
  output logic [AxiAddrW-1:0] m_axi_araddr_o,
  output logic [         7:0] m_axi_arlen_o,
  output logic [         2:0] m_axi_arsize_o,
  output logic [         1:0] m_axi_arburst_o,
  output logic                m_axi_arlock_o,
  output logic [         3:0] m_axi_arcache_o,
  output logic [         2:0] m_axi_arprot_o,
  output logic [         3:0] m_axi_arqos_o,
  output logic                m_axi_arvalid_o,
  input  logic                m_axi_arready_i,

  // Read data
  input  logic [  AxiIdW-1:0] m_axi_rid_i,
  input  logic [AxiDataW-1:0] m_axi_rdata_i,
  input  logic [         1:0] m_axi_rresp_i,
  input  logic                m_axi_rlast_i,
  input  logic                m_axi_rvalid_i,
  output logic                m_axi_rready_o
);

  // ==========================================================================
  // Bus constants
  // ==========================================================================
  localparam logic [7:0] BurstLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(ChunkBytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModes = 4'h3;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam int unsigned BeatW = $clog2(BeatsPerLine);
  localparam int unsigned ErrFill = 0;
  localparam int unsigned ErrWb = 1;

  // ID fields: bank above tracker
  function automatic logic [AxiIdW-1:0] axi_id(logic [BankW-1:0] bank,
                                               logic [TrackerW-1:0] tracker);
    return {bank, tracker};
  endfunction

  logic [BankW-1:0] r_bank;
  logic [TrackerW-1:0] r_tracker;
  logic [BankW-1:0] b_bank;
  logic [TrackerW-1:0] b_tracker;

  assign b_bank    = m_axi_bid_i[AxiIdW-1-:BankW];
  assign b_tracker = m_axi_bid_i[TrackerW-1:0];

  // Every read has its gather space when it is issued, so R and B are
  // never held low out of reset.
  assign m_axi_rready_o = rst_ni;
  assign m_axi_bready_o = rst_ni;

  logic r_take;
  logic b_take;

  assign r_take = m_axi_rvalid_i && m_axi_rready_o;
  assign b_take = m_axi_bvalid_i && m_axi_bready_o;

  // ==========================================================================
  // Read issue
  // ==========================================================================
  // The AR register has a skid entry, so the banks see a ready that depends
  // on registers only and ARREADY never reaches a bank's tracker.
  typedef struct packed {
    logic [AxiIdW-1:0]    id;
    logic [LineAddrW-1:0] line;
  } ar_entry_t;

  logic      [NumBanks-1:0] fill_offer;
  logic      [NumBanks-1:0] fill_grant;
  logic                     ar_take;
  ar_entry_t                ar_new;
  logic                     ar_valid_q;
  ar_entry_t                ar_q;
  logic                     skid_valid_q;
  ar_entry_t                skid_q;
  logic                     ar_pop;

  for (genvar b = 0; b < NumBanks; b++) begin : g_fill_offer
    assign fill_offer[b] = fill_req_i[b].valid && !skid_valid_q;
  end

  sau_rr_arb #(
    .NumReq(NumBanks)
  ) u_read_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (fill_offer),
    .grant_o(fill_grant)
  );

  assign fill_req_ready_o = fill_grant;
  assign ar_take          = fill_grant != '0;
  assign ar_pop           = ar_valid_q && m_axi_arready_i;

  always_comb begin
    ar_new = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (fill_grant[b]) begin
        ar_new.id   = axi_id(BankW'(b), fill_req_i[b].tracker);
        ar_new.line = fill_req_i[b].line;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q   <= 1'b0;
      ar_q         <= '0;
      skid_valid_q <= 1'b0;
      skid_q       <= '0;
    end else if (!ar_valid_q || ar_pop) begin
      if (skid_valid_q) begin
        ar_valid_q   <= 1'b1;
        ar_q         <= skid_q;
        skid_valid_q <= 1'b0;
      end else begin
        ar_valid_q <= ar_take;
        if (ar_take) begin
          ar_q <= ar_new;
        end
      end
    end else if (ar_take) begin
      skid_valid_q <= 1'b1;
      skid_q       <= ar_new;
    end
  end

  assign m_axi_arid_o    = ar_q.id;
  assign m_axi_araddr_o  = {ar_q.line, LineOffW'(0)};
  assign m_axi_arlen_o   = BurstLen;
  assign m_axi_arsize_o  = BurstSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = CacheModes;
  assign m_axi_arprot_o  = '0;
  assign m_axi_arqos_o   = '0;
  assign m_axi_arvalid_o = ar_valid_q;

  // ==========================================================================
  // Read return
  // ==========================================================================
  // R beats are registered as they arrive and every lookup by ID works on
  // the registered beat, which still reaches its bank one cycle after the
  // handshake.
  logic              r_valid_q;
  logic [AxiIdW-1:0] r_id_q;
  logic [       1:0] r_resp_q;
  logic              r_last_q;
  logic [ChunkW-1:0] r_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_resp_q  <= '0;
      r_last_q  <= 1'b0;
      r_data_q  <= '0;
    end else begin
      r_valid_q <= r_take;
      if (r_take) begin
        r_id_q   <= m_axi_rid_i;
        r_resp_q <= m_axi_rresp_i;
        r_last_q <= m_axi_rlast_i;
        r_data_q <= m_axi_rdata_i;
      end
    end
  end

  assign r_bank    = r_id_q[AxiIdW-1-:BankW];
  assign r_tracker = r_id_q[TrackerW-1:0];

  // Per ID: line of the read, beat count and first error of the burst
  logic [LineAddrW-1:0] read_line_q [NumBanks][Trackers];
  logic [    BeatW-1:0] beat_count_q[NumBanks][Trackers];
  logic                 error_seen_q[NumBanks][Trackers];
  logic                 error_dec_q [NumBanks][Trackers];

  logic [    BeatW-1:0] r_beat;
  logic                 r_error;
  logic                 r_failed;
  logic                 r_decode;
  logic [LineAddrW-1:0] r_line;

  for (genvar b = 0; b < NumBanks; b++) begin : g_read_bank
    for (genvar t = 0; t < Trackers; t++) begin : g_read_id
      localparam logic [AxiIdW-1:0] Id = AxiIdW'((b << TrackerW) | t);

      logic issued;
      logic returned;

      assign issued   = ar_take && ar_new.id == Id;
      assign returned = r_valid_q && r_id_q == Id;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_line_q[b][t]  <= '0;
          beat_count_q[b][t] <= '0;
          error_seen_q[b][t] <= 1'b0;
          error_dec_q[b][t]  <= 1'b0;
        end else begin
          if (issued) begin
            read_line_q[b][t] <= ar_new.line;
          end
          if (returned) begin
            beat_count_q[b][t] <= r_last_q ? '0 : beat_count_q[b][t] + 1'b1;
            if (r_last_q) begin
              error_seen_q[b][t] <= 1'b0;
              error_dec_q[b][t]  <= 1'b0;
            end else if (r_error && !error_seen_q[b][t]) begin
              error_seen_q[b][t] <= 1'b1;
              error_dec_q[b][t]  <= r_resp_q == RespDecErr;
            end
          end
        end
      end
    end
  end

  // SLVERR and DECERR both have the high response bit set
  assign r_error = r_resp_q[1];

  always_comb begin
    r_beat   = '0;
    r_failed = r_error;
    r_decode = r_resp_q == RespDecErr;
    r_line   = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned t = 0; t < Trackers; t++) begin
        if (r_id_q == axi_id(BankW'(b), TrackerW'(t))) begin
          r_beat = beat_count_q[b][t];
          r_line = read_line_q[b][t];
          if (error_seen_q[b][t]) begin
            r_failed = 1'b1;
            r_decode = error_dec_q[b][t];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      fill_beat_o[b].valid   = r_valid_q && 32'(r_bank) == b;
      fill_beat_o[b].tracker = r_tracker;
      fill_beat_o[b].beat    = r_beat;
      fill_beat_o[b].error   = r_error;
      fill_beat_o[b].data    = r_data_q;
    end
  end

  // ==========================================================================
  // Write-back buffers
  // ==========================================================================
  // A buffer is queued for its AW when filled, issued once its AW is taken
  // into the AW register, and free again when its B response arrives.
  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_QUEUED,
    SLOT_ISSUED
  } slot_e;

  slot_e                 slot_state_q  [NumSlots];
  logic  [ TrackerW-1:0] slot_tracker_q[NumSlots];
  logic  [LineAddrW-1:0] slot_line_q   [NumSlots];
  logic  [    LineW-1:0] slot_data_q   [NumSlots];

  logic  [ NumSlots-1:0] slot_fill;
  logic  [ NumSlots-1:0] slot_issue;
  logic  [ NumSlots-1:0] slot_answer;
  logic  [ NumBanks-1:0] aw_offer;
  logic  [ NumBanks-1:0] aw_grant;
  logic  [    SlotW-1:0] aw_pick;
  logic                  aw_load;

  // Lowest free buffer of each bank takes its push
  for (genvar b = 0; b < NumBanks; b++) begin : g_wb_bank
    logic [WbBuffers-1:0] free;
    logic [WbBuffers-1:0] queued;
    logic [WbBuffers-1:0] first_free;
    logic [WbBuffers-1:0] first_queued;

    for (genvar s = 0; s < WbBuffers; s++) begin : g_state
      assign free[s]   = slot_state_q[b*WbBuffers+s] == SLOT_FREE;
      assign queued[s] = slot_state_q[b*WbBuffers+s] == SLOT_QUEUED;
    end

    assign first_free   = free & (~free + 1'b1);
    assign first_queued = queued & (~queued + 1'b1);
    assign aw_offer[b]  = queued != '0;

    for (genvar s = 0; s < WbBuffers; s++) begin : g_slot
      localparam int unsigned Slot = b * WbBuffers + s;

      assign slot_fill[Slot] = wb_i[b].valid && first_free[s];
      assign slot_issue[Slot] = aw_load && aw_grant[b] && first_queued[s];
      assign slot_answer[Slot] = b_take && 32'(b_bank) == b && slot_state_q[Slot] == SLOT_ISSUED &&
                                 slot_tracker_q[Slot] == b_tracker;
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_store
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_state_q[s]   <= SLOT_FREE;
        slot_tracker_q[s] <= '0;
        slot_line_q[s]    <= '0;
      end else if (slot_fill[s]) begin
        slot_state_q[s]   <= SLOT_QUEUED;
        slot_tracker_q[s] <= wb_i[s/WbBuffers].tracker;
        slot_line_q[s]    <= wb_i[s/WbBuffers].line;
      end else if (slot_issue[s]) begin
        slot_state_q[s] <= SLOT_ISSUED;
      end else if (slot_answer[s]) begin
        slot_state_q[s] <= SLOT_FREE;
      end
    end

    // Line data need no reset, a buffer is read only after its push
    always_ff @(posedge clk_i) begin
      if (slot_fill[s]) begin
        slot_data_q[s] <= wb_i[s/WbBuffers].data;
      end
    end
  end

  // ==========================================================================
  // Write address
  // ==========================================================================
  logic                 aw_valid_q;
  logic [   AxiIdW-1:0] aw_id_q;
  logic [LineAddrW-1:0] aw_line_q;
  logic [    SlotW-1:0] aw_slot_q;
  logic                 aw_hs;

  assign aw_hs   = aw_valid_q && m_axi_awready_i;
  assign aw_load = !aw_valid_q || m_axi_awready_i;

  sau_rr_arb #(
    .NumReq(NumBanks)
  ) u_write_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (aw_offer & {NumBanks{aw_load}}),
    .grant_o(aw_grant)
  );

  logic [AxiIdW-1:0] aw_id;
  logic [LineAddrW-1:0] aw_line;

  always_comb begin
    aw_pick = '0;
    aw_id   = '0;
    aw_line = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned s = 0; s < WbBuffers; s++) begin
        if (slot_issue[b*WbBuffers+s]) begin
          aw_pick = SlotW'(b * WbBuffers + s);
          aw_id   = axi_id(BankW'(b), slot_tracker_q[b*WbBuffers+s]);
          aw_line = slot_line_q[b*WbBuffers+s];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
      aw_line_q  <= '0;
      aw_slot_q  <= '0;
    end else if (aw_load) begin
      aw_valid_q <= slot_issue != '0;
      if (slot_issue != '0) begin
        aw_id_q   <= aw_id;
        aw_line_q <= aw_line;
        aw_slot_q <= aw_pick;
      end
    end
  end

  assign m_axi_awid_o    = aw_id_q;
  assign m_axi_awaddr_o  = {aw_line_q, LineOffW'(0)};
  assign m_axi_awlen_o   = BurstLen;
  assign m_axi_awsize_o  = BurstSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = CacheModes;
  assign m_axi_awprot_o  = '0;
  assign m_axi_awqos_o   = '0;
  assign m_axi_awvalid_o = aw_valid_q;

  // ==========================================================================
  // Write data
  // ==========================================================================
  // Buffers whose AW has been taken wait here in AW order. Every buffer is
  // in the queue at most once, so it never overflows.
  localparam int unsigned OrderDepth = NumSlots;
  localparam int unsigned OrderW = (OrderDepth > 1) ? $clog2(OrderDepth) : 1;

  logic [ SlotW-1:0] order_q       [OrderDepth];
  logic [OrderW-1:0] order_head_q;
  logic [OrderW-1:0] order_tail_q;
  logic [  OrderW:0] order_count_q;
  logic              order_pop;
  logic [ SlotW-1:0] w_slot;

  logic              w_valid_q;
  logic              w_last_q;
  logic [ChunkW-1:0] w_data_q;
  logic [ BeatW-1:0] w_beat_q;
  logic              w_load;
  logic              w_next;
  logic [ChunkW-1:0] w_chunk;

  assign w_slot    = order_q[order_head_q];
  assign w_load    = !w_valid_q || m_axi_wready_i;
  assign w_next    = w_load && order_count_q != '0;
  assign order_pop = w_next && w_beat_q == BeatW'(BeatsPerLine - 1);

  function automatic logic [OrderW-1:0] order_step(logic [OrderW-1:0] pointer);
    return (32'(pointer) == OrderDepth - 1) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (aw_hs) begin
        order_tail_q <= order_step(order_tail_q);
      end
      if (order_pop) begin
        order_head_q <= order_step(order_head_q);
      end
      order_count_q <= order_count_q + (OrderW + 1)'(aw_hs) - (OrderW + 1)'(order_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_hs) begin
      order_q[order_tail_q] <= aw_slot_q;
    end
  end

  always_comb begin
    w_chunk = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (32'(w_slot) == s) begin
        w_chunk = slot_data_q[s][w_beat_q*ChunkW+:ChunkW];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
      w_data_q  <= '0;
      w_beat_q  <= '0;
    end else if (w_load) begin
      w_valid_q <= w_next;
      if (w_next) begin
        w_data_q <= w_chunk;
        w_last_q <= order_pop;
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = '1;
  assign m_axi_wlast_o  = w_last_q;
  assign m_axi_wvalid_o = w_valid_q;

  // ==========================================================================
  // Write response
  // ==========================================================================
  logic [LineAddrW-1:0] b_line;

  always_comb begin
    b_line = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (slot_answer[s]) begin
        b_line = slot_line_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_done_o <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        wb_done_o[b].valid   <= b_take && 32'(b_bank) == b;
        wb_done_o[b].tracker <= b_tracker;
        wb_done_o[b].error   <= m_axi_bresp_i[1];
      end
    end
  end

  // ==========================================================================
  // Bus errors
  // ==========================================================================
  // A fill and a write-back can fail in the same cycle, so each has its own
  // entry and the registers count both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_err_o <= '0;
    end else begin
      bus_err_o[ErrFill].valid     <= r_valid_q && r_last_q && r_failed;
      bus_err_o[ErrFill].writeback <= 1'b0;
      bus_err_o[ErrFill].decode    <= r_decode;
      bus_err_o[ErrFill].line      <= r_line;

      bus_err_o[ErrWb].valid       <= b_take && m_axi_bresp_i[1];
      bus_err_o[ErrWb].writeback   <= 1'b1;
      bus_err_o[ErrWb].decode      <= m_axi_bresp_i == RespDecErr;
      bus_err_o[ErrWb].line        <= b_line;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned NumIds = 1 << AxiIdW;

  logic [NumIds-1:0] read_busy_q;
  logic [NumIds-1:0] write_busy_q;
  logic [       3:0] w_sent_q;
  logic [  SlotW:0]  aw_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q  <= '0;
      write_busy_q <= '0;
      w_sent_q     <= '0;
      aw_ahead_q   <= '0;
    end else begin
      if (ar_pop) begin
        read_busy_q[m_axi_arid_o] <= 1'b1;
      end
      if (r_take && m_axi_rlast_i) begin
        read_busy_q[m_axi_rid_i] <= 1'b0;
      end
      if (aw_hs) begin
        write_busy_q[m_axi_awid_o] <= 1'b1;
      end
      if (b_take) begin
        write_busy_q[m_axi_bid_i] <= 1'b0;
      end
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        w_sent_q <= m_axi_wlast_o ? '0 : w_sent_q + 1'b1;
      end
      aw_ahead_q <= aw_ahead_q + (SlotW + 1)'(aw_hs) -
                    (SlotW + 1)'(m_axi_wvalid_o && m_axi_wready_i && m_axi_wlast_o);
    end
  end

  // Handshake stability
  assert property (m_axi_arvalid_o && !m_axi_arready_i |=>
                   m_axi_arvalid_o && $stable({m_axi_arid_o, m_axi_araddr_o}))
  else $error("AR dropped or changed before ARREADY");

  assert property (m_axi_awvalid_o && !m_axi_awready_i |=>
                   m_axi_awvalid_o && $stable({m_axi_awid_o, m_axi_awaddr_o}))
  else $error("AW dropped or changed before AWREADY");

  assert property (m_axi_wvalid_o && !m_axi_wready_i |=>
                   m_axi_wvalid_o && $stable({m_axi_wdata_o, m_axi_wlast_o}))
  else $error("W dropped or changed before WREADY");

  // Bursts
  assert property (m_axi_wvalid_o |-> aw_ahead_q != '0)
  else $error("W beat without a write address ahead of it");

  assert property (m_axi_wvalid_o |-> m_axi_wlast_o == (w_sent_q == 4'(BeatsPerLine - 1)))
  else $error("WLAST not on beat %0d of its burst", BeatsPerLine);

  assert property (m_axi_arvalid_o |-> !read_busy_q[m_axi_arid_o])
  else $error("read issued on ID %0d while its last read is in flight", m_axi_arid_o);

  assert property (m_axi_rvalid_i |-> read_busy_q[m_axi_rid_i])
  else $error("R beat for ID %0d without a read in flight", m_axi_rid_i);

  assert property (r_valid_q |-> r_last_q == (r_beat == BeatW'(BeatsPerLine - 1)))
  else $error("RLAST not on beat %0d of its burst for ID %0d", BeatsPerLine, r_id_q);

  assert property (m_axi_bvalid_i |-> write_busy_q[m_axi_bid_i])
  else $error("B response for ID %0d without a write in flight", m_axi_bid_i);

  assert property (m_axi_bvalid_i |-> slot_answer != '0)
  else $error("B response for ID %0d matches no write-back buffer", m_axi_bid_i);

  // Buffers
  for (genvar b = 0; b < NumBanks; b++) begin : g_wb_check
    assert property (wb_i[b].valid |-> g_wb_bank[b].free != '0)
    else $error("bank %0d pushed a write-back with every buffer taken", b);
  end

  assert property (order_count_q <= (OrderW + 1)'(OrderDepth))
  else $error("W order queue beyond its depth");

  assert property ($onehot0(slot_answer))
  else $error("one B response matched two buffers");
  // verilog_format: on
`endif

endmodule
