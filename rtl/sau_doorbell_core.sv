// ============================================================================
// sau_doorbell_core.sv
// Doorbells, compares and interrupt line of one core
// ============================================================================
module sau_doorbell_core
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg = SauClusterCfg,

  localparam int unsigned NumDoorbells = Cfg.doorbells_per_core
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    in_reset_i,
  input  logic [       TimeW-1:0] time_i,
  input  logic                    reload_i,
  input  logic                    last_arm_i,
  input  logic [NumDoorbells-1:0] last_arm_select_i,
  input  logic                    last_arm_frame_match_i,
  input  logic                    ring_i,
  input  logic                    arm_i,
  input  logic                    arm_at_once_i,
  input  logic                    disarm_i,
  input  logic                    claim_i,
  input  logic                    enable_i,
  input  logic [NumDoorbells-1:0] select_i,
  input  logic [       DataW-1:0] data_i,
  output logic [NumDoorbells-1:0] pending_o,
  output logic [NumDoorbells-1:0] enable_o,
  output logic                    still_armed_o,
  output logic                    irq_o
);

  // ==========================================================================
  // Doorbell state
  // ==========================================================================
  logic [NumDoorbells-1:0] pending_q;
  logic [NumDoorbells-1:0] armed_q;
  logic [NumDoorbells-1:0] enable_q;
  logic [       TimeW-1:0] compare_q     [NumDoorbells];
  logic [NumDoorbells-1:0] frame_match_q;

  // ==========================================================================
  // Compare bank
  // ==========================================================================
  // Each doorbell has one equality comparator, split into its frame and
  // cycle halves. The registered frame half serves the reload rule in the
  // next cycle, except for a doorbell armed in the pulse cycle, whose new
  // frame is checked against the old frame by the unit instead.
  logic [NumDoorbells-1:0] frame_match;
  logic [NumDoorbells-1:0] cycle_match;
  logic [NumDoorbells-1:0] skipped;
  logic [NumDoorbells-1:0] timed;

  always_comb begin
    for (int i = 0; i < NumDoorbells; i++) begin
      frame_match[i] = compare_q[i][TimeW-1:CycleW] == time_i[TimeW-1:CycleW];
      cycle_match[i] = compare_q[i][CycleW-1:0] == time_i[CycleW-1:0];

      if (last_arm_i && last_arm_select_i[i]) begin
        skipped[i] = reload_i && last_arm_frame_match_i;
      end else begin
        skipped[i] = reload_i && frame_match_q[i];
      end

      timed[i] = armed_q[i] && ((frame_match[i] && cycle_match[i]) || skipped[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    frame_match_q <= frame_match;
  end

  // ==========================================================================
  // Operation decode
  // ==========================================================================
  logic [NumDoorbells-1:0] rung;
  logic [NumDoorbells-1:0] armed_now;
  logic [NumDoorbells-1:0] disarmed;
  logic [NumDoorbells-1:0] fire;

  always_comb begin
    for (int i = 0; i < NumDoorbells; i++) begin
      rung[i]      = ring_i && select_i[i];
      armed_now[i] = arm_i && select_i[i];
      disarmed[i]  = disarm_i && select_i[i];
      fire[i]      = timed[i] || rung[i] || (armed_now[i] && arm_at_once_i);
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================
  logic [NumDoorbells-1:0] pending_d;
  logic [NumDoorbells-1:0] armed_d;
  logic [NumDoorbells-1:0] enable_d;

  // A new arm wins over the clear from a firing of the old compare value in
  // the same cycle. That firing is still delivered through the pending bit.
  always_comb begin
    if (in_reset_i) begin
      pending_d = '0;
      armed_d   = '0;
      enable_d  = '0;
    end else begin
      pending_d = claim_i ? fire : (pending_q | fire);
      armed_d   = (armed_q & ~fire & ~disarmed & ~armed_now) |
                  (armed_now & {NumDoorbells{!arm_at_once_i}});
      enable_d = enable_i ? data_i[NumDoorbells-1:0] : enable_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      armed_q   <= '0;
      enable_q  <= '0;
    end else begin
      pending_q <= pending_d;
      armed_q   <= armed_d;
      enable_q  <= enable_d;
    end
  end

  // Compare values are data and keep no reset
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumDoorbells; i++) begin
      if (armed_now[i]) begin
        compare_q[i] <= data_i;
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  assign pending_o     = pending_q;
  assign enable_o      = enable_q;
  // A disarm never meets a ring or an arm in its cycle, so only a timed
  // firing counts here, which keeps the arm compare off this path.
  assign still_armed_o = |(armed_q & ~timed & select_i);

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= !in_reset_i && |(pending_q & enable_q);
    end
  end

  // The reset gate sits after the register because the line must drop in
  // the first cycle of a requester reset.
  assign irq_o = irq_q && !in_reset_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({ring_i, arm_i, disarm_i, claim_i, enable_i}))
  else $error("more than one doorbell operation in a cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ring_i || arm_i || disarm_i) |-> $onehot(select_i))
  else $error("doorbell select is not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_reset_i |-> !irq_o)
  else $error("interrupt while the core is in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_reset_i |=> pending_q == '0 && armed_q == '0 && enable_q == '0)
  else $error("core reset left doorbell state behind");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_reset_i |=> (pending_q & $past(fire)) == $past(fire))
  else $error("a firing did not set its pending bit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !in_reset_i |=> (armed_q & $past(fire & ~armed_now)) == '0)
  else $error("a fired doorbell stayed armed");
  // verilog_format: on
`endif

endmodule
