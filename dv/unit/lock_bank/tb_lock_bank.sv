// ============================================================================
// tb_lock_bank.sv
// Unit testbench of the lock banks and waiter table
// ============================================================================
module tb_lock_bank;

  import sau_pkg::*;
  import lock_bank_tb_pkg::*;
  import lock_bank_env_pkg::*;

  // ==========================================================================
  // Clock
  // ==========================================================================
  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Units: 8-bit and 4-bit tickets
  // ==========================================================================
  lock_bank_if wide_bus ();
  lock_bank_if narrow_bus ();

  assign wide_bus.clk   = clk;
  assign narrow_bus.clk = clk;

  lock_bank_harness #(.Cfg(TbCfg)) u_wide (.bus(wide_bus));

  lock_bank_harness #(.Cfg(TbNarrowCfg)) u_narrow (.bus(narrow_bus));

  // ==========================================================================
  // Tests
  // ==========================================================================
  initial begin
    lock_bank_env wide;
    lock_bank_env narrow;
    wide             = new(wide_bus, TbCfg.ticket_bits, "");
    narrow           = new(narrow_bus, TbNarrowCfg.ticket_bits, "narrow_");
    narrow_bus.rst_n = 1'b0;
    wide.run_all();
    narrow.run_all();
    $display("%0d passed, %0d failed", wide.passed + narrow.passed, wide.failed + narrow.failed);
    if (wide.failed + narrow.failed != 0) $fatal(1, "lock bank tests failed");
    $finish;
  end

endmodule
