// ============================================================================
// tb_dispatch.sv
// Job dispatcher top-level testbench
// ============================================================================
module tb_dispatch;

  import sau_dispatch_pkg::*;
  import sau_dispatch_tb_types_pkg::*;
  import sau_dispatch_env_pkg::*;

  // ==========================================================================
  // Clock and ports
  // ==========================================================================
  logic clk = 1'b1;
  always #5 clk = ~clk;

  sau_dispatch_if bus (.clk(clk));

  // ==========================================================================
  // Design
  // ==========================================================================
  sau_dispatch #(
      .Cfg    (DispatchFullCfg),
      .req_t  (sau_dispatch_req_t),
      .rsp_t  (sau_dispatch_rsp_t),
      .start_t(sau_dispatch_start_t),
      .done_t (sau_dispatch_done_t)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (bus.rst_n),
      .src_rst_ni       (bus.src_rst_n),
      .acc_rst_ni       (bus.acc_rst_n),
      .time_i           (bus.time_base),
      .req_valid_i      (bus.req_valid),
      .req_ready_o      (bus.req_ready),
      .req_i            (bus.req),
      .rsp_valid_o      (bus.rsp_valid),
      .rsp_ready_i      (bus.rsp_ready),
      .rsp_o            (bus.rsp),
      .acc_start_valid_o(bus.start_valid),
      .acc_start_ready_i(bus.start_ready),
      .acc_start_o      (bus.start),
      .acc_done_valid_i (bus.done_valid),
      .acc_done_i       (bus.done),
      .irq_o            (bus.irq),
      .psel_i           (bus.psel),
      .penable_i        (bus.penable),
      .pwrite_i         (bus.pwrite),
      .paddr_i          (bus.paddr),
      .pwdata_i         (bus.pwdata),
      .pstrb_i          (bus.pstrb),
      .pprot_i          (bus.pprot),
      .prdata_o         (bus.prdata),
      .pready_o         (bus.pready),
      .pslverr_o        (bus.pslverr)
  );

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    sau_dsp_env  env;
    sau_dsp_test test;
    string       name;
    int unsigned seed;

    // Seed from +SEED when given, for simulators without a seed option
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", name)) name = "dsp_smoke";

    env  = new(bus);
    test = create_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("test %s, seed %0d", name, seed);

    test.configure();
    env.start();
    test.run();
  end

endmodule
