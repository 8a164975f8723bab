// ============================================================================
// tb_drain.sv
// Drain unit testbench over three configurations
// ============================================================================
module tb_drain;
  import sau_pkg::*;

  // ==========================================================================
  // Configurations
  // ==========================================================================
  // The small build has a short quiet period and saturates ages after seven
  // cycles.
  localparam sau_cfg_t SmallCfg = '{
      num_req: 4,
      num_cores: 2,
      num_locks: 8,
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
      drain_quiet_cycles: 3,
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

  drain_bench #(
    .Cfg (SauClusterCfg),
    .Name("cluster")
  ) u_cluster (
    .clk_i   (clk),
    .passed_o(passed[0]),
    .failed_o(failed[0]),
    .done_o  (done[0])
  );

  drain_bench #(
    .Cfg (SauFabricCfg),
    .Name("fabric")
  ) u_fabric (
    .clk_i   (clk),
    .passed_o(passed[1]),
    .failed_o(failed[1]),
    .done_o  (done[1])
  );

  drain_bench #(
    .Cfg (SmallCfg),
    .Name("small")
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

    wait (done[0] && done[1] && done[2]);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < NumBenches; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "drain unit testbench failed");
    end
    $finish;
  end

endmodule
