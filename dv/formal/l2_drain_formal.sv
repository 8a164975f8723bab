// ============================================================================
// l2_drain_formal.sv
// Formal harness of the L2 drain unit
// ============================================================================
module sau_l2_drain_formal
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
    input logic         [NumPorts-1:0]                    store_hs_i,
    input sau_l2_done_t [NumBanks-1:0]                    done_i,
    input logic         [NumPorts-1:0][1:0][DiscardW-1:0] discard_i
);

  // Stores of one port are queued or hold reserved output beats
  localparam int unsigned MaxStores = Cfg.port_queue_depth + Cfg.out_queue_beats;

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
  // Drain unit under proof
  // ==========================================================================
  logic [NumPorts-1:0] drain_ack;
  logic [NumPorts-1:0] drain_epoch;

  sau_l2_drain #(
      .Cfg(Cfg)
  ) u_drain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drain_req_i  (drain_req_i),
      .drain_ack_o  (drain_ack),
      .drain_epoch_o(drain_epoch),
      .store_hs_i   (store_hs_i),
      .done_i       (done_i),
      .discard_i    (discard_i)
  );

  // ==========================================================================
  // Neighbours
  // ==========================================================================
  // Stores leave only after their handshake, and a port never has more than
  // its queue and output beats hold.
  logic [NumPorts-1:0][1:0][7:0] outstanding_q;
  logic [NumPorts-1:0][1:0][7:0] outstanding_d;
  logic [NumPorts-1:0]           neighbours_ok;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      neighbours_ok[port] = 1'b1;
      for (int unsigned epoch = 0; epoch < 2; epoch++) begin
        logic [7:0] leave;
        leave = 8'(discard_i[port][epoch]);
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          leave += 8'(done_i[bank].valid && done_i[bank].store && (32'(done_i[bank].port) == port) &&
                      (done_i[bank].drain_epoch == epoch[0]));
        end
        if (leave > outstanding_q[port][epoch]) begin
          neighbours_ok[port] = 1'b0;
        end
        outstanding_d[port][epoch] = outstanding_q[port][epoch] - leave +
                                     8'(store_hs_i[port] && (drain_epoch[port] == epoch[0]));
      end
      if (32'(outstanding_d[port][0]) + 32'(outstanding_d[port][1]) > MaxStores) begin
        neighbours_ok[port] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        assume (!done_i[bank].valid || (32'(done_i[bank].port) < NumPorts));
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        assume (neighbours_ok[port]);
      end
    end
  end

endmodule
