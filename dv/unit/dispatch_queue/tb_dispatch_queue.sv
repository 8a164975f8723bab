// ============================================================================
// tb_dispatch_queue.sv
// Job queue testbench at full and formal sizes
// ============================================================================
module tb_dispatch_queue;
  import sau_dispatch_pkg::*;

  // ==========================================================================
  // Benches
  // ==========================================================================
  localparam int NumBenches = 2;
  localparam int HalfPeriod = 5;

  logic clk;
  int   passed[NumBenches];
  int   failed[NumBenches];
  logic done  [NumBenches];

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  dispatch_queue_bench #(
      .Cfg      (DispatchFullCfg),
      .Name     ("full"),
      .NumCycles(20000),
      .LongWait (1'b1)
  ) u_full (
      .clk_i   (clk),
      .passed_o(passed[0]),
      .failed_o(failed[0]),
      .done_o  (done[0])
  );

  dispatch_queue_bench #(
      .Cfg      (DispatchFormalCfg),
      .Name     ("formal"),
      .NumCycles(20000),
      .LongWait (1'b0)
  ) u_formal (
      .clk_i   (clk),
      .passed_o(passed[1]),
      .failed_o(failed[1]),
      .done_o  (done[1])
  );

  // ==========================================================================
  // Summary
  // ==========================================================================
  initial begin
    int total_passed;
    int total_failed;

    // A random start can set the done flags before the benches clear them
    wait (done[0] === 1'b0 && done[1] === 1'b0);
    wait (done[0] === 1'b1 && done[1] === 1'b1);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < NumBenches; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "dispatch queue unit test failed");
    end
    $finish;
  end

endmodule
