// ============================================================================
// sau_rr_arb.sv
// Round-robin arbiter, one grant per cycle
// ============================================================================
module sau_rr_arb #(
  parameter int unsigned NumReq = 20
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [NumReq-1:0] req_i,
  output logic [NumReq-1:0] grant_o
);

  // ==========================================================================
  // Search mask
  // ==========================================================================
  // The mask holds the requesters after the last grant. All ones and all
  // zeros both start the search at requester 0.
  logic [NumReq-1:0] mask_q;
  logic [NumReq-1:0] masked;
  logic [NumReq-1:0] after;
  logic [NumReq-1:0] wrapped;

  // The search after the last grant and the one from requester 0 run side by
  // side, and only the final select waits on the masked requests.
  assign masked  = req_i & mask_q;
  assign after   = masked & (~masked + 1'b1);
  assign wrapped = req_i & (~req_i + 1'b1);
  assign grant_o = (masked != '0) ? after : wrapped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (req_i != '0) begin
      mask_q <= ~(grant_o | (grant_o - 1'b1));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property ($onehot0(grant_o))
  else $error("grant not one-hot");

  assert property ((grant_o & ~req_i) == '0)
  else $error("grant without request");

  assert property ((req_i != '0) |-> (grant_o != '0))
  else $error("request left without grant");

  assert property ((masked != '0) |-> ((grant_o & masked) != '0)
                                      && (((grant_o - 1'b1) & masked) == '0))
  else $error("grant passes over a requester after the last grant");

  assert property ((masked == '0) |-> (((grant_o - 1'b1) & req_i) == '0))
  else $error("grant passes over a lower requester");
`endif

endmodule
