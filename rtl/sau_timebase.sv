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
  // Used as a synchronous clear of the count registers as well
  /* verilator lint_off SYNCASYNCNET */
  input  logic              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic              frame_pulse_i,
  output logic [ TimeW-1:0] time_o,
  output logic              reload_o,
  output logic [FrameW-1:0] old_frame_o
);

  // ==========================================================================
  // Frame incrementer
  // ==========================================================================
  // The carry into each bit is the AND of all bits below it, built as a
  // prefix tree. Left to itself, synthesis ripples the 41-bit increment to
  // save area and misses the clock.
  function automatic logic [FrameW-1:0] frame_increment(logic [FrameW-1:0] value);
    logic [FrameW-1:0] ones_below;

    ones_below = value;
    for (int unsigned span = 1; span < FrameW; span *= 2) begin
      for (int unsigned bit_index = FrameW - 1; bit_index >= span; bit_index--) begin
        ones_below[bit_index] = ones_below[bit_index] & ones_below[bit_index-span];
      end
    end
    return value ^ {ones_below[FrameW-2:0], 1'b1};
  endfunction

  // ==========================================================================
  // Counter
  // ==========================================================================
  // The pulse is only registered, as reload_q, and the reload is applied at
  // the output in the next cycle from frame_plus_q, which holds the frame of
  // the previous cycle plus one. The late input then drives a single flop,
  // every increment starts from registers, and time_o is a mux of registers.
  logic              reload_q;
  logic [FrameW-1:0] frame_q;
  logic [FrameW-1:0] frame_plus_q;
  logic [CycleW-1:0] cycle_q;
  logic [FrameW-1:0] time_frame;
  logic [CycleW-1:0] time_cycle;
  logic              cycle_wrap;
  logic [FrameW-1:0] frame_d;

  always_comb begin
    if (reload_q) begin
      time_frame = frame_plus_q;
      time_cycle = '0;
    end else begin
      time_frame = frame_q;
      time_cycle = cycle_q;
    end
  end

  assign time_o = {time_frame, time_cycle};

  // Next count
  // The frame half counts on its own carry, so the cycle half never sees
  // the 41-bit increment. Both increments start from the count registers,
  // not from time_o, whose net fans out to every doorbell compare, and the
  // reload picks among the results last. In a reload cycle the cycle count
  // is zero, so the frame only takes frame_plus_q.
  logic [FrameW-1:0] frame_next;
  logic [FrameW-1:0] frame_plus_next;

  assign frame_next      = frame_increment(frame_q);
  assign frame_plus_next = frame_increment(frame_plus_q);
  assign cycle_wrap      = &cycle_q;

  always_comb begin
    if (reload_q) begin
      frame_d = frame_plus_q;
    end else if (cycle_wrap) begin
      frame_d = frame_next;
    end else begin
      frame_d = frame_q;
    end
  end

  // The count registers are cleared at a clock edge, not asynchronously.
  // time_o leaves the block and the job dispatcher samples it in several
  // registers, so it must change only at clock edges, also when the reset
  // is asserted between them.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reload_q     <= 1'b0;
      frame_q      <= '0;
      frame_plus_q <= FrameW'(1);
      cycle_q      <= '0;
    end else begin
      reload_q     <= frame_pulse_i;
      frame_q      <= frame_d;
      frame_plus_q <= reload_q ? frame_plus_next : frame_next;
      cycle_q      <= reload_q ? CycleW'(1) : cycle_q + 1'b1;
    end
  end

  // ==========================================================================
  // Reload marker
  // ==========================================================================
  logic [FrameW-1:0] old_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_frame_q <= '0;
    end else begin
      old_frame_q <= time_frame;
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
      past_valid_q && reload_o |-> time_o == {$past(time_frame) + 1'b1, CycleW'(0)})
  else $error("frame reload loaded the wrong value");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      past_valid_q && reload_o |-> old_frame_o == $past(time_frame))
  else $error("old frame does not match the pulse cycle");
  // verilog_format: on
`endif

endmodule
