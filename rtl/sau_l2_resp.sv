// ============================================================================
// sau_l2_resp.sv
// L2 output queues and invalidation slots
// ============================================================================
module sau_l2_resp
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg   = L2FullCfg,
  parameter type         rsp_t = sau_l2_rsp_t,

  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumBanks = Cfg.num_banks,
  localparam int unsigned RoomW    = 4
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Port resets
  input logic [NumPorts-1:0]                  in_reset_i,
  input logic [NumPorts-1:0][ResetEpochW-1:0] reset_epoch_i,

  // Bank responses, and their headers one cycle ahead
  input sau_l2_bout_t [NumBanks-1:0] bout_i,
  input sau_l2_bout_t [NumBanks-1:0] bout_next_i,

  // Invalidations
  input  sau_l2_inv_t     [NumBanks-1:0][NumPorts-1:0] inv_i,
  output logic            [NumBanks-1:0][NumPorts-1:0] inv_grant_o,
  output sau_l2_inv_ack_t [NumBanks-1:0][NumPorts-1:0] inv_ack_o,

  // Reservation
  input  logic [NumPorts-1:0]            reserve_i,
  input  logic [NumPorts-1:0]            reserve_line_i,
  output logic [NumPorts-1:0][RoomW-1:0] room_o,

  // Response ports
  output logic [NumPorts-1:0] rsp_valid_o,
  input  logic [NumPorts-1:0] rsp_ready_i,
  output rsp_t [NumPorts-1:0] rsp_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned Beats = Cfg.out_queue_beats;
  localparam int unsigned SlotW = $clog2(Beats);
  localparam int unsigned LevelW = $clog2(Beats + 1);
  localparam int unsigned LineBeats = BeatsPerLine;
  localparam int unsigned EnterW = $clog2(NumBanks * LineBeats + 1);
  localparam int unsigned SumW = (EnterW > LevelW) ? EnterW + 1 : LevelW + 1;

  // One queued beat. Only invalidations carry a line, and they wait in
  // their own slot.
  typedef struct packed {
    sau_l2_kind_e      kind;
    logic [L2TagW-1:0] tag;
    sau_l2_status_e    status;
    logic              last;
    logic [ChunkW-1:0] data;
  } beat_t;

  function automatic beat_t beat_of(sau_l2_kind_e kind, logic [L2TagW-1:0] tag,
                                    sau_l2_status_e status, logic last, logic [ChunkW-1:0] data);
    beat_t beat;

    beat.kind   = kind;
    beat.tag    = tag;
    beat.status = status;
    beat.last   = last;
    beat.data   = data;
    return beat;
  endfunction

  // ==========================================================================
  // Configuration checks
  // ==========================================================================
  if (Beats < LineBeats || Beats >= (1 << RoomW) || (Beats & (Beats - 1)) != 0) begin : g_cfg_beats
    $error(
        "out_queue_beats %0d is not a power of two from %0d to %0d",
        Beats,
        LineBeats,
        (1 << RoomW) - 1
    );
  end

  if (NumBanks < 1 || NumBanks > (1 << BankW)) begin : g_cfg_banks
    $error("num_banks %0d does not fit the bank field", NumBanks);
  end

  if (NumPorts > (1 << PortW)) begin : g_cfg_ports
    $error("num_ports %0d does not fit the port field", NumPorts);
  end

  // ==========================================================================
  // Ports
  // ==========================================================================
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic  [      SlotW-1:0]             read_ptr_q;
    logic  [      SlotW-1:0]             write_ptr_q;
    logic  [     LevelW-1:0]             count_q;
    logic  [     LevelW-1:0]             free_q;
    beat_t                               slot_q        [Beats];

    logic                                inv_valid_q;
    logic  [      BankW-1:0]             inv_bank_q;
    logic  [   TrackerW-1:0]             inv_tracker_q;
    logic  [  LineAddrW-1:0]             inv_line_q;
    logic  [     LevelW-1:0]             ahead_q;

    logic                                inv_show;
    logic                                beat_taken;
    logic                                inv_taken;

    // ------------------------------------------------------------------------
    // Entering responses
    // ------------------------------------------------------------------------
    // Banks enter in bank order behind the write pointer. A response of an
    // older reset epoch is dropped here and its reservation returned. The
    // port reset arrives late, so it stays out of the write positions. In
    // reset the beats are still written, but the pointers and count are
    // cleared and every arriving beat is returned as dropped.
    logic  [   NumBanks-1:0]             hit;
    logic  [   NumBanks-1:0]             fresh;
    logic  [   NumBanks-1:0]             enter;
    logic  [   NumBanks-1:0][EnterW-1:0] size;
    logic  [   NumBanks-1:0][EnterW-1:0] offset;
    logic  [     EnterW-1:0]             entered;
    logic  [     EnterW-1:0]             stale;
    logic  [     EnterW-1:0]             dropped;

    // Compare against a local copy of the port's epoch, to keep the
    // ingress register off the queue counts. The copy lags by one cycle after
    // a reset, and every response of that cycle is dropped. Such a response
    // is of an older epoch anyway, because a new request needs a handshake
    // after the reset and the new epoch has nothing in flight.
    logic  [ResetEpochW-1:0]             epoch_q;
    logic                                after_reset_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        epoch_q       <= '0;
        after_reset_q <= 1'b0;
      end else begin
        epoch_q       <= reset_epoch_i[p];
        after_reset_q <= in_reset_i[p];
      end
    end

    always_comb begin
      entered = '0;
      stale   = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        hit[b]   = bout_i[b].valid && (bout_i[b].port == PortW'(p));
        fresh[b] = !after_reset_q && (bout_i[b].reset_epoch == epoch_q);
        enter[b] = hit[b] && fresh[b];
        size[b]  = !hit[b] ? '0 : bout_i[b].is_line ? EnterW'(LineBeats) : EnterW'(1);
        if (fresh[b]) begin
          entered += size[b];
        end else begin
          stale += size[b];
        end
      end
    end

    // Write offsets. The banks' headers arrive a cycle ahead of their data,
    // so which banks enter and where each one starts behind the write
    // pointer are registered, and the data meet only the final select. The
    // epoch compare for the next cycle reads the ingress's epoch and reset of
    // this one, which the local copies above hold then.
    logic  [   NumBanks-1:0]             enter_next;
    logic  [   NumBanks-1:0][EnterW-1:0] offset_next;
    logic  [   NumBanks-1:0]             enter_q;
    logic  [   NumBanks-1:0][EnterW-1:0] offset_q;

    always_comb begin
      logic [EnterW-1:0] sum;

      sum = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        enter_next[b]  = bout_next_i[b].valid && (bout_next_i[b].port == PortW'(p)) &&
                         !in_reset_i[p] && (bout_next_i[b].reset_epoch == reset_epoch_i[p]);
        offset_next[b] = sum;
        if (enter_next[b]) begin
          sum += bout_next_i[b].is_line ? EnterW'(LineBeats) : EnterW'(1);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enter_q  <= '0;
        offset_q <= '0;
      end else begin
        enter_q  <= enter_next;
        offset_q <= offset_next;
      end
    end

    // Offsets of this cycle's responses, for the checks
    always_comb begin
      logic [EnterW-1:0] sum;

      sum = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        offset[b] = sum;
        if (enter[b]) begin
          sum += size[b];
        end
      end
    end

    assign dropped = in_reset_i[p] ? entered + stale : stale;

    // Slot writes. Every slot's source is found from its distance to the
    // registered write pointer and the bank offsets, so the late data only
    // pass the final select.
    logic  [Beats-1:0] slot_write;
    beat_t [Beats-1:0] slot_data;

    always_comb begin
      for (int unsigned k = 0; k < Beats; k++) begin
        logic [SlotW-1:0] distance;

        distance      = SlotW'(k) - write_ptr_q;
        slot_write[k] = 1'b0;
        slot_data[k]  = '0;
        for (int unsigned b = 0; b < NumBanks; b++) begin
          for (int unsigned j = 0; j < LineBeats; j++) begin
            if (enter_q[b] && ((j == 0) || bout_i[b].is_line)
                && (offset_q[b] + EnterW'(j) == EnterW'(distance))) begin
              slot_write[k] = 1'b1;
              slot_data[k] = slot_data[k] | beat_of(
                bout_i[b].kind,
                bout_i[b].tag,
                bout_i[b].status,
                !bout_i[b].is_line || (j == LineBeats - 1),
                bout_i[b].data[j*ChunkW+:ChunkW]
              );
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned k = 0; k < Beats; k++) begin
        if (slot_write[k]) begin
          slot_q[k] <= slot_data[k];
        end
      end
    end

    // ------------------------------------------------------------------------
    // Queue pointers and reservation
    // ------------------------------------------------------------------------
    logic [LevelW-1:0] count_d;
    logic [  SumW-1:0] free_d;
    logic [LevelW-1:0] reserved;
    logic [LevelW-1:0] flushed;

    assign beat_taken = rsp_valid_o[p] && rsp_ready_i[p] && !inv_show;
    assign reserved = reserve_i[p] ? (reserve_line_i[p] ? LevelW'(LineBeats) : LevelW'(1)) : '0;
    assign flushed = in_reset_i[p] ? count_q : '0;

    assign count_d = in_reset_i[p] ? '0 : count_q + LevelW'(entered) - LevelW'(beat_taken);
    // The reservation arrives late from the ingress arbiters, so it only
    // picks one of three sums.
    logic [SumW-1:0] free_back;

    assign free_back = SumW'(free_q) + SumW'(beat_taken) + SumW'(dropped) + SumW'(flushed);
    assign free_d = !reserve_i[p] ? free_back
                  : reserve_line_i[p] ? free_back - SumW'(LineBeats) : free_back - SumW'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_ptr_q  <= '0;
        write_ptr_q <= '0;
        count_q     <= '0;
        free_q      <= LevelW'(Beats);
      end else begin
        if (in_reset_i[p]) begin
          read_ptr_q  <= '0;
          write_ptr_q <= '0;
        end else begin
          read_ptr_q  <= read_ptr_q + SlotW'(beat_taken);
          write_ptr_q <= write_ptr_q + SlotW'(entered);
        end
        count_q <= count_d;
        free_q  <= LevelW'(free_d);
      end
    end

    assign room_o[p] = RoomW'(free_q);

    // ------------------------------------------------------------------------
    // Invalidation slot
    // ------------------------------------------------------------------------
    // The slot keeps the number of queued beats that entered before it, and
    // shows its invalidation once they have left. A port in reset takes
    // every offer, and each one taken or dropped from the slot is returned
    // as gone in the next cycle. An offer from the bank whose invalidation
    // the reset drops from the slot waits a cycle, because that bank's
    // acknowledgment names one tracker.
    logic        [NumBanks-1:0] offer;
    logic        [NumBanks-1:0] pick;
    logic        [NumBanks-1:0] mask_q;
    logic        [NumBanks-1:0] masked;
    logic                       take;
    sau_l2_inv_t                picked;

    always_comb begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        offer[b] = inv_i[b][p].valid;
      end
    end

    assign masked = offer & mask_q;
    assign pick   = (masked != '0) ? (masked & (~masked + 1'b1)) : (offer & (~offer + 1'b1));
    assign take   = !in_reset_i[p] && !inv_valid_q && (offer != '0);

    logic [BankW-1:0] pick_bank;

    always_comb begin
      picked    = '0;
      pick_bank = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (pick[b]) begin
          picked    = picked | inv_i[b][p];
          pick_bank = pick_bank | BankW'(b);
        end
      end
    end

    assign inv_show  = inv_valid_q && (ahead_q == '0);
    assign inv_taken = inv_show && rsp_valid_o[p] && rsp_ready_i[p];

    sau_l2_inv_ack_t [NumBanks-1:0] drop_q;
    sau_l2_inv_ack_t [NumBanks-1:0] drop_d;

    always_comb begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        logic own;

        own = inv_valid_q && (inv_bank_q == BankW'(b));
        if (in_reset_i[p]) begin
          inv_grant_o[b][p] = offer[b] && !own;
          drop_d[b].valid   = offer[b] || own;
          drop_d[b].tracker = own ? inv_tracker_q : inv_i[b][p].tracker;
        end else begin
          inv_grant_o[b][p] = take && pick[b];
          drop_d[b]         = '0;
        end

        // A drop follows a reset cycle, which leaves the slot empty, so it
        // never meets an accepted invalidation.
        inv_ack_o[b][p].valid   = drop_q[b].valid || (own && inv_taken);
        inv_ack_o[b][p].tracker = drop_q[b].valid ? drop_q[b].tracker : inv_tracker_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drop_q <= '0;
      end else begin
        drop_q <= drop_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q      <= '1;
        inv_valid_q <= 1'b0;
        ahead_q     <= '0;
      end else begin
        if (take) begin
          mask_q <= ~(pick | (pick - 1'b1));
        end

        if (in_reset_i[p] || inv_taken) begin
          inv_valid_q <= 1'b0;
        end else if (take) begin
          inv_valid_q <= 1'b1;
          ahead_q     <= count_d;
        end else if (inv_valid_q && beat_taken) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (take) begin
        inv_bank_q    <= pick_bank;
        inv_tracker_q <= picked.tracker;
        inv_line_q    <= picked.line;
      end
    end

    // ------------------------------------------------------------------------
    // Output beat
    // ------------------------------------------------------------------------
    sau_l2_rsp_t shown;
    beat_t       head;

    assign head = slot_q[read_ptr_q];

    always_comb begin
      shown = '0;
      if (inv_show) begin
        shown.kind = L2_RSP_INV;
        shown.last = 1'b1;
        shown.line = inv_line_q;
      end else begin
        shown.kind   = head.kind;
        shown.tag    = head.tag;
        shown.status = head.status;
        shown.last   = head.last;
        shown.data   = head.data;
      end
    end

    assign rsp_valid_o[p] = ((count_q != '0) || inv_valid_q) && !in_reset_i[p];
    assign rsp_o[p]       = rsp_t'(shown);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_props
    assert property (bout_i[b].valid |-> 32'(bout_i[b].port) < NumPorts)
    else $error("bank %0d response for port %0d, which does not exist", b, bout_i[b].port);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_props
    logic [NumBanks-1:0] grants;
    logic [NumBanks-1:0] unoffered;

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign grants[b]    = inv_grant_o[b][p];
      assign unoffered[b] = inv_grant_o[b][p] && !inv_i[b][p].valid;
    end

    assert property (32'(g_port[p].count_q) + 32'(g_port[p].entered) <= Beats + 32'(
        g_port[p].beat_taken))
    else $error("port %0d output queue overflows", p);

    assert property (!g_port[p].after_reset_q |-> g_port[p].epoch_q == reset_epoch_i[p])
    else $error("port %0d epoch copy differs from the port's epoch", p);

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank_epoch
      assert property (g_port[p].after_reset_q && g_port[p].hit[b]
          |-> bout_i[b].reset_epoch != reset_epoch_i[p])
      else $error("port %0d response of the current epoch in the cycle after a reset", p);
    end

    assert property (g_port[p].enter_q == g_port[p].enter)
    else $error("port %0d registered entries differ from the banks' responses", p);

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank_offset
      assert property (g_port[p].enter[b] |-> g_port[p].offset_q[b] == g_port[p].offset[b])
      else $error("port %0d registered write offset of bank %0d is wrong", p, b);
    end

    assert property ($countones(g_port[p].slot_write) == 32'(g_port[p].entered))
    else $error("port %0d entering beat lost or written twice", p);

    assert property (32'(g_port[p].reserved) <= 32'(g_port[p].free_q))
    else $error("port %0d reserves more beats than are free", p);

    assert property (32'(g_port[p].free_q) + 32'(g_port[p].count_q) <= Beats)
    else $error("port %0d holds more beats than it reserved", p);

    assert property (32'(g_port[p].free_d) <= Beats)
    else $error("port %0d returns more beats than it reserved", p);

    assert property (g_port[p].inv_valid_q |-> g_port[p].ahead_q <= g_port[p].count_q)
    else $error("port %0d invalidation waits on beats that are not queued", p);

    assert property ((g_port[p].drop_q != '0) |-> !g_port[p].inv_valid_q)
    else $error("port %0d drop acknowledgment meets a held invalidation", p);

    assert property (unoffered == '0)
    else $error("port %0d invalidation granted without an offer", p);

    assert property (!in_reset_i[p] |-> $onehot0(grants))
    else $error("port %0d slot takes two invalidations", p);

    assert property (in_reset_i[p] |-> !rsp_valid_o[p] && !reserve_i[p])
    else $error("port %0d active in reset", p);

    assert property (in_reset_i[p] |=> g_port[p].count_q == '0 && !g_port[p].inv_valid_q)
    else $error("port %0d output queue not emptied by its reset", p);

    // The beats of a line leave on consecutive cycles while the port takes
    // them.
    assert property (g_port[p].beat_taken && !g_port[p].head.last && !in_reset_i[p] ##1
        !in_reset_i[p] |-> rsp_valid_o[p] && !g_port[p].inv_show)
    else $error("port %0d line burst broken", p);

    assert property (rsp_valid_o[p] && !rsp_ready_i[p] && !in_reset_i[p] ##1 !in_reset_i[p]
        |-> rsp_valid_o[p] && $stable(
        rsp_o[p]
    ))
    else $error("port %0d response beat changed while waiting", p);
  end
`endif

endmodule
