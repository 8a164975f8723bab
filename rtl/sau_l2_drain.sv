// ============================================================================
// sau_l2_drain.sv
// L2 drain epochs, store counts and acknowledgments
// ============================================================================
module sau_l2_drain
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg = L2FullCfg,

  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumBanks = Cfg.num_banks,
  localparam int unsigned DiscardW = 3
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Drain handshake
  input  logic [NumPorts-1:0] drain_req_i,
  output logic [NumPorts-1:0] drain_ack_o,

  // Store counts
  output logic         [NumPorts-1:0]                    drain_epoch_o,
  input  logic         [NumPorts-1:0]                    store_hs_i,
  input  sau_l2_done_t [NumBanks-1:0]                    done_i,
  input  logic         [NumPorts-1:0][1:0][DiscardW-1:0] discard_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // Stores of one port are either queued or admitted, and admitted requests
  // hold reserved output beats, which bounds each count.
  localparam int unsigned MaxStores = Cfg.port_queue_depth + Cfg.out_queue_beats;
  localparam int unsigned StoreW = $clog2(MaxStores + 1);
  localparam int unsigned DoneSumW = $clog2(NumBanks + 1);
  localparam int unsigned SumW = StoreW + 1;

  // ==========================================================================
  // Configuration checks
  // ==========================================================================
  if (NumPorts > (1 << PortW)) begin : g_cfg_ports
    $error("num_ports %0d does not fit the port field", NumPorts);
  end

  if (Cfg.port_queue_depth >= (1 << DiscardW)) begin : g_cfg_depth
    $error("port_queue_depth %0d does not fit the discard field", Cfg.port_queue_depth);
  end

  // ==========================================================================
  // Ports
  // ==========================================================================
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic                     req_q;
    logic                     req_seen_q;
    logic                     epoch_q;
    logic [1:0][  StoreW-1:0] count_q;
    logic                     pending_q;
    logic                     waiting_q;
    logic                     ack_q;

    logic                     rise;
    logic                     open;
    logic                     flip;
    logic                     awaited;
    logic [1:0][DoneSumW-1:0] done_count;
    logic [1:0][    SumW-1:0] count_d;

    // ------------------------------------------------------------------------
    // Registered request
    // ------------------------------------------------------------------------
    // The request can fall between clock edges when the synchronization
    // unit's block reset is asserted. Every rule below reads this one
    // register, so all of them see the fall in the same cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_q <= 1'b0;
      end else begin
        req_q <= drain_req_i[p];
      end
    end

    // ------------------------------------------------------------------------
    // Epoch flip
    // ------------------------------------------------------------------------
    // A drain flips only once the other epoch's count has emptied. That
    // count holds stores only after an abandoned drain, and no handshake
    // joins it while the flip waits, so the wait is bounded.
    assign rise             = req_q && !req_seen_q;
    assign open             = req_q && (rise || pending_q);
    assign flip             = open && (count_q[!epoch_q] == '0);
    assign drain_epoch_o[p] = epoch_q ^ flip;
    assign awaited          = !drain_epoch_o[p];

    // ------------------------------------------------------------------------
    // Counts per epoch
    // ------------------------------------------------------------------------
    always_comb begin
      for (int unsigned e = 0; e < 2; e++) begin
        done_count[e] = '0;
        for (int unsigned b = 0; b < NumBanks; b++) begin
          done_count[e] += DoneSumW'(done_i[b].valid && done_i[b].store
                                     && (done_i[b].port == PortW'(p))
                                     && (done_i[b].drain_epoch == e[0]));
        end
        count_d[e] = SumW'(count_q[e]) + SumW'(store_hs_i[p] && (drain_epoch_o[p] == e[0]))
                   - SumW'(done_count[e]) - SumW'(discard_i[p][e]);
      end
    end

    // ------------------------------------------------------------------------
    // Handshake
    // ------------------------------------------------------------------------
    logic waiting;
    logic drained;

    assign waiting = req_q && (flip || waiting_q);
    assign drained = (count_d[awaited] == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_seen_q <= 1'b0;
        epoch_q    <= 1'b0;
        count_q    <= '0;
        pending_q  <= 1'b0;
        waiting_q  <= 1'b0;
      end else begin
        req_seen_q <= req_q;
        epoch_q    <= drain_epoch_o[p];
        for (int unsigned e = 0; e < 2; e++) begin
          count_q[e] <= StoreW'(count_d[e]);
        end
        pending_q <= open && !flip;
        waiting_q <= waiting && !drained;
      end
    end

    // No asynchronous clear here, because the synchronization unit samples
    // the acknowledgment in several registers and it must change only at
    // clock edges, also when rst_ni falls between them. Its input is low
    // while the reset holds req_q clear, so it clears at the first edge in
    // reset.
    always_ff @(posedge clk_i) begin
      ack_q <= waiting && drained;
    end

    assign drain_ack_o[p] = ack_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_props
    logic request;
    logic request_seen_q;
    logic open_q;
    logic flipped_q;
    logic awaited_q;
    logic epoch_seen_q;
    logic port_rise;
    logic flips;
    logic unflipped;
    logic other_empty;

    // Drain state rebuilt from the ports and the registered request
    assign request     = g_port[p].req_q;
    assign port_rise   = drain_req_i[p] && !request;
    assign flips       = drain_epoch_o[p] != epoch_seen_q;
    assign unflipped   = request && (g_port[p].rise || open_q) && !flipped_q;
    assign other_empty = g_port[p].count_q[!epoch_seen_q] == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_seen_q <= 1'b0;
        open_q         <= 1'b0;
        flipped_q      <= 1'b0;
        awaited_q      <= 1'b0;
        epoch_seen_q   <= 1'b0;
      end else begin
        request_seen_q <= request;
        epoch_seen_q   <= drain_epoch_o[p];
        if (!request || drain_ack_o[p]) begin
          open_q    <= 1'b0;
          flipped_q <= 1'b0;
        end else begin
          if (g_port[p].rise) begin
            open_q <= 1'b1;
          end
          if (flips) begin
            flipped_q <= 1'b1;
            awaited_q <= epoch_seen_q;
          end
        end
      end
    end

    assert property (drain_ack_o[p] |-> request_seen_q)
    else $error("port %0d drain acknowledged with the registered request low a cycle before", p);

    assert property (drain_ack_o[p] |-> open_q && flipped_q)
    else $error("port %0d drain acknowledged without an open flipped drain", p);

    assert property (drain_ack_o[p] |-> g_port[p].count_q[awaited_q] == '0)
    else $error("port %0d drain acknowledged with stores outstanding", p);

    assert property (flips |-> unflipped && other_empty)
    else $error("port %0d drain epoch flipped out of turn", p);

    assert property (unflipped && other_empty |-> flips)
    else $error("port %0d drain epoch not flipped with the other epoch empty", p);

    // Once flipped, the drain is acknowledged in the first cycle after the
    // old epoch's count is zero at the end of a cycle. The request may
    // already be low in that cycle.
    assert property (open_q && flipped_q && g_port[p].count_q[awaited_q] == '0 |-> drain_ack_o[p])
    else $error("port %0d drain not acknowledged with its old epoch empty", p);

    // With nothing outstanding a drain is acknowledged two cycles after its
    // rise, whatever the request does after the rise.
    assert property (port_rise ##1 other_empty && g_port[p].count_d[epoch_seen_q] == '0
        |=> drain_ack_o[p])
    else $error("port %0d drain with nothing outstanding not acknowledged at rise + 2", p);

    for (genvar e = 0; e < 2; e++) begin : g_epoch
      assert property (32'(g_port[p].count_q[e]) + 32'(store_hs_i[p] && drain_epoch_o[p] == e)
          >= 32'(g_port[p].done_count[e]) + 32'(discard_i[p][e]))
      else $error("port %0d epoch %0d store count below zero", p, e);

      assert property (32'(g_port[p].count_q[e]) <= MaxStores)
      else $error("port %0d epoch %0d store count above its bound", p, e);
    end
  end
`endif

endmodule
