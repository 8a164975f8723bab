// ============================================================================
// tb_cluster.sv
// Cluster build top-level testbench
// ============================================================================
module tb_cluster;

  import sau_pkg::*;
  import sau_tb_types_pkg::*;
  import sau_env_pkg::*;
  import sau_tests_pkg::*;

  // ==========================================================================
  // Clock and signals
  // ==========================================================================
  // The clock starts high so that the first falling edge lies inside cycle 0.
  logic clk = 1'b1;
  always #5 clk = ~clk;

  sau_cluster_if bus (.clk(clk));

  // ==========================================================================
  // Design
  // ==========================================================================
  sau_cluster #(
    .Cfg   (TbCfg),
    .req_t (sau_req_t),
    .rsp_t (sau_rsp_t)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (bus.rst_n),
    .req_rst_ni    (bus.req_rst_n),
    .req_valid_i   (bus.req_valid),
    .req_ready_o   (bus.req_ready),
    .req_i         (bus.req),
    .rsp_valid_o   (bus.rsp_valid),
    .rsp_o         (bus.rsp),
    .bcast_o       (bus.bcast),
    .drain_req_o   (bus.drain_req),
    .drain_ack_i   (bus.drain_ack),
    .frame_pulse_i (bus.frame_pulse),
    .time_o        (bus.time_base),
    .db_irq_o      (bus.db_irq),
    .sup_irq_o     (bus.sup_irq),
    .starve_o      (bus.starve),
    .psel_i        (bus.psel),
    .penable_i     (bus.penable),
    .pwrite_i      (bus.pwrite),
    .paddr_i       (bus.paddr),
    .pwdata_i      (bus.pwdata),
    .pstrb_i       (bus.pstrb),
    .pprot_i       (bus.pprot),
    .prdata_o      (bus.prdata),
    .pready_o      (bus.pready),
    .pslverr_o     (bus.pslverr)
  );

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    sau_env      env;
    sau_test     test;
    string       name;
    int unsigned seed;

    if (TbCfg.fabric) $fatal(1, "SAU_TB_CFG names a fabric configuration");

    // Seed from +SEED when given, for simulators without a seed option
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", name)) name = "smoke_atomic";

    env  = new(bus);
    test = create_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("test %s, seed %0d, %0d requesters, %0d locks", name, seed, NumReq, TbCfg.num_locks);

    fork
      env.run();
    join_none
    test.run();
    env.finish();
  end

endmodule
