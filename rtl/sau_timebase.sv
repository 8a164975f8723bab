// ============================================================================
// sau_timebase.sv
// 64-bit time base with frame reload
// ============================================================================
module sau_timebase
  import sau_pkg::*;
#(
  // Kept for the common unit interface, the time base has no option
  /* verilator lint_off UNUSEDPARAM */
  parameter sau_cfg_t Cfg = SauClusterCfg
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              frame_pulse_i,
  output logic [ TimeW-1:0] time_o,
  output logic              reload_o,
  output logic [FrameW-1:0] old_frame_o
);

  // ==========================================================================
  // Counter
  // ==========================================================================
  logic [FrameW-1:0] frame_q;
  logic [CycleW-1:0] cycle_q;
  logic [FrameW-1:0] frame_d;
  logic [CycleW-1:0] cycle_d;
  logic              cycle_wrap;

  // The frame half counts on its own carry, so the cycle half never sees
  // the 41-bit increment.
  assign cycle_wrap = &cycle_q;

  always_comb begin
    if (frame_pulse_i || cycle_wrap) begin
      frame_d = frame_q + 1'b1;
    end else begin
      frame_d = frame_q;
    end

    if (frame_pulse_i) begin
      cycle_d = '0;
    end else begin
      cycle_d = cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
      cycle_q <= '0;
    end else begin
      frame_q <= frame_d;
      cycle_q <= cycle_d;
    end
  end

  assign time_o = {frame_q, cycle_q};

  // ==========================================================================
  // Reload marker
  // ==========================================================================
  logic              reload_q;
  logic [FrameW-1:0] old_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_q    <= 1'b0;
      old_frame_q <= '0;
    end else begin
      reload_q    <= frame_pulse_i;
      old_frame_q <= frame_q;
    end
  end

  assign reload_o    = reload_q;
  assign old_frame_o = old_frame_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  logic past_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q |-> time_o > $past(time_o))
  else $error("time base did not move forward");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q && !reload_o |-> time_o == $past(time_o) + 1'b1)
  else $error("time base skipped without a reload");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q && reload_o |-> time_o == {$past(frame_q) + 1'b1, CycleW'(0)})
  else $error("frame reload loaded the wrong value");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q && reload_o |-> old_frame_o == $past(frame_q))
  else $error("old frame does not match the pulse cycle");
  // verilog_format: on
`endif

endmodule
