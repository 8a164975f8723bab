// ============================================================================
// tb_ram.sv
// Unit testbench of the RAM wrappers
// ============================================================================
module tb_ram;

  // ==========================================================================
  // Shapes
  // ==========================================================================
  // One-port: data macro, tag macro with padding, both tilings, a part-used
  // tag macro, flops at the limit and below it
  localparam int unsigned OnePorts = 7;
  localparam int unsigned OneDepth[OnePorts] = '{256, 64, 512, 192, 32, 64, 16};
  localparam int unsigned OneWidth[OnePorts] = '{256, 144, 300, 64, 256, 64, 40};

  // 1R1W: 64-row macro, alone and in two columns, 128-row macro, alone and
  // tiled, flops
  localparam int unsigned TwoPorts = 6;
  localparam int unsigned TwoDepth[TwoPorts] = '{64, 64, 128, 512, 32, 64};
  localparam int unsigned TwoWidth[TwoPorts] = '{64, 100, 64, 64, 64, 32};

  localparam int unsigned Agents    = OnePorts + TwoPorts;
  localparam int unsigned ClockHalf = 5;

  // ==========================================================================
  // Clock and agents
  // ==========================================================================
  logic                      clk;
  int unsigned               passed [Agents];
  int unsigned               failed [Agents];
  logic        [Agents-1:0]  done;

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  for (genvar index = 0; index < OnePorts; index++) begin : g_one_port
    ram_1rw_agent #(
      .Depth(OneDepth[index]),
      .Width(OneWidth[index])
    ) u_agent (
      .clk   (clk),
      .passed(passed[index]),
      .failed(failed[index]),
      .done  (done[index])
    );
  end

  for (genvar index = 0; index < TwoPorts; index++) begin : g_two_port
    ram_1r1w_agent #(
      .Depth(TwoDepth[index]),
      .Width(TwoWidth[index])
    ) u_agent (
      .clk   (clk),
      .passed(passed[OnePorts+index]),
      .failed(failed[OnePorts+index]),
      .done  (done[OnePorts+index])
    );
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  initial begin
    int unsigned total_passed;
    int unsigned total_failed;

    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int unsigned index = 0; index < Agents; index++) begin
      total_passed += passed[index];
      total_failed += failed[index];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || total_passed == 0) begin
      $fatal(1, "tb_ram failed");
    end
    $finish;
  end

endmodule
