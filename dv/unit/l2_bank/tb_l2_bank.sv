// ============================================================================
// tb_l2_bank.sv
// Unit testbench of one L2 bank
// ============================================================================
module tb_l2_bank;

  import sau_l2_pkg::*;
  import l2_bank_env_pkg::*;

  localparam int unsigned ClockHalf = 5;

  // ==========================================================================
  // Clock and banks: full size and formal size
  // ==========================================================================
  logic clk;

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  l2_bank_if full_bus ();
  l2_bank_if small_bus ();

  assign full_bus.clk  = clk;
  assign small_bus.clk = clk;

  l2_bank_harness #(.Cfg(L2FullCfg)) u_full (.bus(full_bus));

  l2_bank_harness #(.Cfg(L2FormalCfg)) u_small (.bus(small_bus));

  // ==========================================================================
  // Tests
  // ==========================================================================
  initial begin
    bank_env full_env;
    bank_env formal_env;
    int      passed;
    int      failed;

    full_env   = new(full_bus, L2FullCfg, "full", 12000);
    formal_env = new(small_bus, L2FormalCfg, "formal", 8000);
    formal_env.hold_reset();
    full_env.run_all();
    full_env.hold_reset();
    formal_env.run_all();
    passed = full_env.model.passed + formal_env.model.passed;
    failed = full_env.model.failed + formal_env.model.failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "L2 bank tests failed");
    $finish;
  end

endmodule
