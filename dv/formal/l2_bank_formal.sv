// ============================================================================
// l2_bank_formal.sv
// Formal harness of one L2 bank
// ============================================================================
module sau_l2_bank_formal
  import sau_l2_pkg::*;
#(
    parameter sau_l2_cfg_t Cfg       = L2FormalCfg,
    // Memory answers and invalidation steps, in cycles
    parameter int unsigned FillBound = 8,
    parameter int unsigned InvBound  = 2,
    // Request lines in use: 2^LineBits lines from line 0
    parameter int unsigned LineBits  = 3,

    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumCores = Cfg.num_cores,
    localparam int unsigned Trackers = Cfg.trackers
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0] in_reset_i,

    // Ingress candidate
    input logic                new_valid_i,
    input logic [   PortW-1:0] new_port_i,
    input logic                new_tag_i,
    input logic [         4:0] new_op_i,
    input logic [LineBits-1:0] new_line_i,
    input logic [LineOffW-1:0] new_offset_i,
    input logic                new_size64_i,
    input logic [   MaskW-1:0] new_mask_i,
    input logic [  ChunkW-1:0] new_data_i,
    input logic                new_keep_i,
    input logic                new_drain_epoch_i,
    input logic                new_reset_epoch_i,

    // Response unit
    input logic [NumPorts-1:0] inv_grant_i,
    input logic [NumPorts-1:0] inv_ack_valid_i,

    // Memory port
    input logic                fill_req_ready_i,
    input logic                fill_beat_valid_i,
    input logic [TrackerW-1:0] fill_beat_tracker_i,
    input logic                fill_beat_error_i,
    input logic [  ChunkW-1:0] fill_beat_data_i,
    input logic                wb_done_valid_i,
    input logic                wb_done_error_i,

    // Maintenance walker
    input logic          walk_valid_i,
    input sau_l2_maint_e walk_kind_i,
    input logic          walk_set_i,
    input logic          walk_way_i
);

  localparam int unsigned Keys = NumPorts * 4;

  // ==========================================================================
  // Block reset
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // ==========================================================================
  // Bank under proof
  // ==========================================================================
  logic                               new_accept;
  sau_l2_breq_t                       new_req;
  sau_l2_hazard_t                     hazard;
  sau_l2_hazard_t                     hazard_next;
  sau_l2_bout_t                       bout;
  sau_l2_done_t                       done;
  sau_l2_inv_t         [NumPorts-1:0] inv;
  sau_l2_inv_ack_t     [NumPorts-1:0] inv_ack;
  sau_l2_fill_req_t                   fill_req;
  sau_l2_fill_beat_t                  fill_beat;
  sau_l2_wb_t                         wb;
  sau_l2_wb_done_t                    wb_done;
  sau_l2_walk_t                       walk;
  logic                               walk_ready;
  sau_l2_walk_result_t                walk_result;
  logic                               walk_busy;
  sau_l2_events_t                     events;

  sau_l2_bank #(
      .Cfg (Cfg),
      .Bank(0)
  ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_reset_i      (in_reset_i),
      .new_valid_i     (new_valid_i),
      .new_req_i       (new_req),
      .new_accept_o    (new_accept),
      .hazard_o        (hazard),
      .hazard_next_o   (hazard_next),
      .bout_o          (bout),
      .done_o          (done),
      .inv_o           (inv),
      .inv_grant_i     (inv_grant_i),
      .inv_ack_i       (inv_ack),
      .fill_req_o      (fill_req),
      .fill_req_ready_i(fill_req_ready_i),
      .fill_beat_i     (fill_beat),
      .wb_o            (wb),
      .wb_done_i       (wb_done),
      .walk_i          (walk),
      .walk_ready_o    (walk_ready),
      .walk_result_o   (walk_result),
      .walk_busy_o     (walk_busy),
      .events_o        (events)
  );

  // ==========================================================================
  // Ingress candidate
  // ==========================================================================
  // Checks as the ingress makes them at the queue entry
  logic misaligned;
  logic is_core;

  assign misaligned = new_size64_i ? (new_offset_i[2:0] != '0) : (new_offset_i[1:0] != '0);
  assign is_core    = 32'(new_port_i) < NumCores;

  always_comb begin
    new_req             = '0;
    new_req.port        = new_port_i;
    new_req.tag         = L2TagW'(new_tag_i);
    new_req.op          = sau_l2_op_e'(new_op_i);
    new_req.addr        = L2AddrW'({new_line_i, new_offset_i});
    new_req.size64      = new_size64_i;
    new_req.mask        = new_mask_i;
    new_req.data        = new_data_i;
    new_req.keep        = is_core && new_keep_i && (new_op_i == 5'(L2_WRITE));
    new_req.drain_epoch = new_drain_epoch_i;
    new_req.reset_epoch = ResetEpochW'(new_reset_epoch_i);
    if (!l2_is_known(new_op_i)) begin
      new_req.status = L2_ST_BAD_OP;
    end else if (l2_is_atomic(new_op_i) && misaligned) begin
      new_req.status = L2_ST_MISALIGNED;
    end else if (((new_op_i == 5'(L2_READ)) || (new_op_i == 5'(L2_WRITE))) && (new_mask_i == '0)) begin
      new_req.status = L2_ST_EMPTY_MASK;
    end else begin
      new_req.status = L2_ST_OK;
    end
  end

  // Requests in flight, by port, reset epoch and tag
  logic [Keys-1:0] flight_q;
  logic [Keys-1:0] admit_key;
  logic [Keys-1:0] done_key;

  always_comb begin
    admit_key = '0;
    done_key  = '0;
    for (int unsigned key = 0; key < Keys; key++) begin
      admit_key[key] = new_valid_i && new_accept &&
                       ({new_port_i, new_reset_epoch_i, new_tag_i} == (PortW + 2)'(key));
      done_key[key]  = bout.valid && ({bout.port, bout.reset_epoch[0], bout.tag[0]} ==
                                      (PortW + 2)'(key));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= (flight_q & ~done_key) | admit_key;
    end
  end

  // A port never reuses a tag of its epoch before the answer, the data
  // hazard holds a candidate of the written pair at another line, and an
  // error request is never held.
  logic candidate_ok;

  always_comb begin
    candidate_ok = (32'(new_port_i) < NumPorts);
    for (int unsigned key = 0; key < Keys; key++) begin
      if (flight_q[key] && ({new_port_i, new_reset_epoch_i, new_tag_i} == (PortW + 2)'(key))) begin
        candidate_ok = 1'b0;
      end
    end
    if (hazard.valid && (new_req.status == L2_ST_OK) && (new_req.addr[LineOffW] == hazard.pair) &&
        (new_req.addr[L2AddrW-1:LineOffW] != hazard.line)) begin
      candidate_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni && new_valid_i) begin
      assume (candidate_ok);
    end
  end

  // ==========================================================================
  // Invalidation slots
  // ==========================================================================
  // One slot per core port. An offer is granted only into a free slot, and
  // the acknowledgment names the slot's tracker, in the grant cycle or later.
  logic [NumPorts-1:0]               slot_valid_q;
  logic [NumPorts-1:0][TrackerW-1:0] slot_tracker_q;
  logic [NumPorts-1:0][         3:0] offer_wait_q;
  logic [NumPorts-1:0][         3:0] slot_wait_q;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      inv_ack[port].valid   = inv_ack_valid_i[port];
      inv_ack[port].tracker = slot_valid_q[port] ? slot_tracker_q[port] : inv[port].tracker;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q   <= '0;
      slot_tracker_q <= '0;
      offer_wait_q   <= '0;
      slot_wait_q    <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (inv_ack_valid_i[port]) begin
          slot_valid_q[port] <= 1'b0;
        end else if (inv_grant_i[port]) begin
          slot_valid_q[port]   <= 1'b1;
          slot_tracker_q[port] <= inv[port].tracker;
        end
        offer_wait_q[port] <= (inv[port].valid && !inv_grant_i[port]) ? offer_wait_q[port] + 4'd1 : '0;
        slot_wait_q[port]  <= (slot_valid_q[port] && !inv_ack_valid_i[port]) ? slot_wait_q[port] + 4'd1 : '0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        assume (!inv_grant_i[port] || (inv[port].valid && !slot_valid_q[port]));
        assume (!inv_ack_valid_i[port] || slot_valid_q[port] || inv_grant_i[port]);
        assume (32'(offer_wait_q[port]) < InvBound);
        assume (32'(slot_wait_q[port]) < InvBound);
      end
    end
  end

  // ==========================================================================
  // Memory port
  // ==========================================================================
  // A read is taken within the bound, and its four beats come in order, one
  // per cycle over all trackers, from the third cycle after the read was
  // taken to the bound. A write-back is answered from the sixth cycle after
  // its push to the bound.
  logic [Trackers-1:0]      read_open_q;
  logic [Trackers-1:0][1:0] read_beat_q;
  logic [Trackers-1:0][3:0] read_age_q;
  logic [         3:0]      read_wait_q;
  logic [Trackers-1:0]      wb_open_q;
  logic [Trackers-1:0][3:0] wb_age_q;
  logic [Trackers-1:0]      wb_pick;

  always_comb begin
    fill_beat         = '0;
    fill_beat.valid   = fill_beat_valid_i;
    fill_beat.tracker = fill_beat_tracker_i;
    fill_beat.beat    = read_beat_q[fill_beat_tracker_i[0]];
    fill_beat.error   = fill_beat_error_i;
    fill_beat.data    = fill_beat_data_i;

    wb_pick           = '0;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (wb_open_q[tracker] && (wb_age_q[tracker] >= 4'd5) && (wb_pick == '0)) begin
        wb_pick[tracker] = 1'b1;
      end
    end
    wb_done         = '0;
    wb_done.valid   = wb_done_valid_i;
    wb_done.tracker = wb_pick[1] ? TrackerW'(1) : TrackerW'(0);
    wb_done.error   = wb_done_error_i;

    walk            = '0;
    walk.valid      = walk_valid_i;
    walk.kind       = walk_kind_i;
    walk.set        = L2SetW'(walk_set_i);
    walk.way        = L2WayW'(walk_way_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= '0;
      read_beat_q <= '0;
      read_age_q  <= '0;
      read_wait_q <= '0;
      wb_open_q   <= '0;
      wb_age_q    <= '0;
    end else begin
      read_wait_q <= (fill_req.valid && !fill_req_ready_i) ? read_wait_q + 4'd1 : '0;
      for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
        if (read_open_q[tracker] && (read_age_q[tracker] != '1)) begin
          read_age_q[tracker] <= read_age_q[tracker] + 4'd1;
        end
        if (fill_beat_valid_i && (32'(fill_beat_tracker_i) == tracker)) begin
          read_beat_q[tracker] <= read_beat_q[tracker] + 2'd1;
          if (read_beat_q[tracker] == 2'd3) begin
            read_open_q[tracker] <= 1'b0;
          end
        end
        if (fill_req.valid && fill_req_ready_i && (32'(fill_req.tracker) == tracker)) begin
          read_open_q[tracker] <= 1'b1;
          read_beat_q[tracker] <= '0;
          read_age_q[tracker]  <= '0;
        end

        if (wb_open_q[tracker] && (wb_age_q[tracker] != '1)) begin
          wb_age_q[tracker] <= wb_age_q[tracker] + 4'd1;
        end
        if (wb_done_valid_i && wb_pick[tracker]) begin
          wb_open_q[tracker] <= 1'b0;
        end
        if (wb.valid && (32'(wb.tracker) == tracker)) begin
          wb_open_q[tracker] <= 1'b1;
          wb_age_q[tracker]  <= '0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (32'(read_wait_q) < FillBound);
      assume (!fill_beat_valid_i || ((32'(fill_beat_tracker_i) < Trackers) &&
                                     read_open_q[fill_beat_tracker_i[0]] &&
                                     (read_age_q[fill_beat_tracker_i[0]] >= 4'd2)));
      assume (!wb_done_valid_i || (wb_pick != '0));
      for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
        assume (!read_open_q[tracker] || (32'(read_age_q[tracker]) < FillBound));
        assume (!wb_open_q[tracker] || (32'(wb_age_q[tracker]) < FillBound));
      end
      assume (!walk_valid_i || (walk_kind_i != L2_MAINT_NONE));
`ifdef L2_NO_WALK
      assume (!walk_valid_i);
`endif
    end
  end

endmodule
