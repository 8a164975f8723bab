// ============================================================================
// tb_ingress.sv
// Ingress unit testbench over three configurations
// ============================================================================
module tb_ingress;
  import sau_pkg::*;

  // ==========================================================================
  // Configurations
  // ==========================================================================
  // The small build saturates head ages after seven cycles of waiting
  localparam sau_cfg_t SmallCfg = '{
      num_req: 4,
      num_cores: 2,
      num_locks: 4,
      num_lock_banks: 2,
      ticket_bits: 4,
      num_mem_banks: 1,
      lanes_per_bank: 2,
      words_per_bank: 8,
      doorbells_per_core: 4,
      num_classes: 4,
      port_queue_depth: 2,
      release_queue_depth: 2,
      fabric_table_depth: 8,
      event_fifo_depth: 4,
      drain_quiet_cycles: 8,
      age_bits: 3,
      fabric: 1'b0
  };

  localparam int NumBenches = 3;
  localparam int HalfPeriod = 5;

  // ==========================================================================
  // Benches
  // ==========================================================================
  logic clk;
  int   passed[NumBenches];
  int   failed[NumBenches];
  logic done  [NumBenches];

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  ingress_bench #(
    .Cfg      (SauClusterCfg),
    .Name     ("cluster"),
    .NumCycles(20000)
  ) u_cluster (
    .clk_i   (clk),
    .passed_o(passed[0]),
    .failed_o(failed[0]),
    .done_o  (done[0])
  );

  ingress_bench #(
    .Cfg      (SauFabricCfg),
    .Name     ("fabric"),
    .NumCycles(20000)
  ) u_fabric (
    .clk_i   (clk),
    .passed_o(passed[1]),
    .failed_o(failed[1]),
    .done_o  (done[1])
  );

  ingress_bench #(
    .Cfg      (SmallCfg),
    .Name     ("small"),
    .NumCycles(20000)
  ) u_small (
    .clk_i   (clk),
    .passed_o(passed[2]),
    .failed_o(failed[2]),
    .done_o  (done[2])
  );

  // ==========================================================================
  // Summary
  // ==========================================================================
  initial begin
    int total_passed;
    int total_failed;

    // The benches clear their done flags at time zero, and a random start
    // can set them before that, so the summary waits for each flag to fall
    // first.
    wait (done[0] === 1'b0 && done[1] === 1'b0 && done[2] === 1'b0);
    wait (done[0] === 1'b1 && done[1] === 1'b1 && done[2] === 1'b1);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < NumBenches; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "ingress unit test failed");
    end
    $finish;
  end

endmodule
