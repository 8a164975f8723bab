// ============================================================================
// l2_drain_props.sv
// Drain acknowledgment property of the L2 drain unit
// ============================================================================
module sau_l2_drain_props
  import sau_l2_pkg::*;
#(
    parameter sau_l2_cfg_t Cfg = L2FormalCfg,

    localparam int unsigned NumPorts = Cfg.num_ports,
    localparam int unsigned NumBanks = Cfg.num_banks,
    localparam int unsigned DiscardW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         [NumPorts-1:0]                    drain_req_i,
    input logic         [NumPorts-1:0]                    drain_ack_i,
    input logic         [NumPorts-1:0]                    drain_epoch_i,
    input logic         [NumPorts-1:0]                    store_hs_i,
    input sau_l2_done_t [NumBanks-1:0]                    done_i,
    input logic         [NumPorts-1:0][1:0][DiscardW-1:0] discard_i
);

  // ==========================================================================
  // Stores outstanding per port and epoch
  // ==========================================================================
  // Each count is kept three times: every store of the epoch, those handed
  // over no later than the port's latest rise, and those handed over before
  // its latest flip. A store that leaves is taken from the later ones first,
  // so the early counts are upper bounds.
  localparam int unsigned CountW = 8;

  typedef logic [CountW-1:0] count_t;

  count_t [NumPorts-1:0][1:0] total_q;
  count_t [NumPorts-1:0][1:0] early_q;
  count_t [NumPorts-1:0][1:0] flip_early_q;
  logic   [NumPorts-1:0]      epoch_q;
  logic   [NumPorts-1:0]      flipped_q;
  logic   [NumPorts-1:0]      flip;
  count_t [NumPorts-1:0][1:0] leave;
  count_t [NumPorts-1:0][1:0] total_d;
  logic   [NumPorts-1:0]      seen_q;
  logic   [NumPorts-1:0]      held_q;
  logic                       running_q;
  logic   [NumPorts-1:0]      rise;
  logic   [NumPorts-1:0]      leave_ok;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      rise[port]     = drain_req_i[port] && !seen_q[port];
      flip[port]     = drain_epoch_i[port] != epoch_q[port];
      leave_ok[port] = 1'b1;
      for (int unsigned epoch = 0; epoch < 2; epoch++) begin
        leave[port][epoch] = count_t'(discard_i[port][epoch]);
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          if (done_i[bank].valid && done_i[bank].store && (32'(done_i[bank].port) == port) &&
              (done_i[bank].drain_epoch == epoch[0])) begin
            leave[port][epoch] = leave[port][epoch] + count_t'(1);
          end
        end
        if (leave[port][epoch] > total_q[port][epoch]) begin
          leave_ok[port] = 1'b0;
        end
        total_d[port][epoch] = total_q[port][epoch] - leave[port][epoch] +
                               count_t'(store_hs_i[port] && (drain_epoch_i[port] == epoch[0]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= '0;
      held_q       <= '0;
      running_q    <= 1'b0;
      total_q      <= '0;
      early_q      <= '0;
      flip_early_q <= '0;
      epoch_q      <= '0;
      flipped_q    <= '0;
    end else begin
      seen_q    <= drain_req_i;
      held_q    <= seen_q;
      running_q <= 1'b1;
      total_q   <= total_d;
      epoch_q   <= drain_epoch_i;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (flip[port]) begin
          flipped_q[port] <= 1'b1;
        end else if (rise[port]) begin
          flipped_q[port] <= 1'b0;
        end
        for (int unsigned epoch = 0; epoch < 2; epoch++) begin
          if (rise[port]) begin
            early_q[port][epoch] <= total_d[port][epoch];
          end else if (early_q[port][epoch] > total_q[port][epoch] - leave[port][epoch]) begin
            early_q[port][epoch] <= total_q[port][epoch] - leave[port][epoch];
          end
          if (flip[port]) begin
            flip_early_q[port][epoch] <= total_q[port][epoch] - leave[port][epoch];
          end else if (flip_early_q[port][epoch] > total_q[port][epoch] - leave[port][epoch]) begin
            flip_early_q[port][epoch] <= total_q[port][epoch] - leave[port][epoch];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The acknowledgment of cycle c is decided from the request of c - 2, so
  // it needs the request high from the rise through that cycle.
  logic drain_empty;
  logic drain_flip;
  logic drain_held;
  logic drain_reset;

  always_comb begin
    drain_empty = 1'b1;
    drain_flip  = 1'b1;
    drain_held  = 1'b1;
    drain_reset = 1'b1;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (drain_ack_i[port] && ((early_q[port][0] != '0) || (early_q[port][1] != '0))) begin
        drain_empty = 1'b0;
      end
      if (drain_ack_i[port] && (!flipped_q[port] || (flip_early_q[port][0] != '0) ||
                                (flip_early_q[port][1] != '0))) begin
        drain_flip = 1'b0;
      end
      if (drain_ack_i[port] && !held_q[port]) begin
        drain_held = 1'b0;
      end
      if (drain_ack_i[port] && !running_q) begin
        drain_reset = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      drain_empty_a : assert (drain_empty);
      drain_flip_a : assert (drain_flip);
      drain_held_a : assert (drain_held);
      drain_reset_a : assert (drain_reset);
    end
  end

`ifdef L2_COVER
  // Port 0 abandons a drain with stores left, raises it again and hands
  // over a store in every cycle from that rise to the acknowledgment. A
  // drain is abandoned when its request falls in c - 1 and it has no
  // acknowledgment by the end of c.
  logic acked_q;
  logic abandoned_q;
  logic streaming_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_q     <= 1'b0;
      abandoned_q <= 1'b0;
      streaming_q <= 1'b0;
    end else begin
      if (rise[0]) begin
        acked_q <= 1'b0;
      end else if (drain_ack_i[0]) begin
        acked_q <= 1'b1;
      end
      if (held_q[0] && !seen_q[0] && !acked_q && !drain_ack_i[0] && (total_q[0] != '0)) begin
        abandoned_q <= 1'b1;
      end
      if (rise[0]) begin
        streaming_q <= abandoned_q && store_hs_i[0];
      end else if (!store_hs_i[0]) begin
        streaming_q <= 1'b0;
      end
    end
  end

  ack_c :
  cover property (@(posedge clk_i) rst_ni && drain_ack_i[0]);
  ack_after_abandon_c :
  cover property (@(posedge clk_i) rst_ni && drain_ack_i[0] && streaming_q && store_hs_i[0]);
`endif
`else
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    drain_leave_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) leave_ok[port])
    else $error("port %0d: more stores left than were handed over", port);
  end

  drain_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_empty)
  else $error("drain acknowledged with a store handed over up to its rise outstanding");

  drain_flip_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_flip)
  else $error("drain acknowledged without a flip, or with a store from before it outstanding");

  drain_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_held)
  else $error("drain acknowledged with the request low two cycles before");

  drain_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_reset)
  else $error("drain acknowledged in the first cycle after the block reset");
`endif

endmodule
