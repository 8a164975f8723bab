// ============================================================================
// tb_l2.sv
// Shared L2 top-level testbench
// ============================================================================
module tb_l2;

  import sau_l2_pkg::*;
  import sau_l2_model_pkg::*;
  import sau_l2_env_pkg::*;

  // ==========================================================================
  // Clock and ports
  // ==========================================================================
  logic clk = 1'b1;
  always #5 clk = ~clk;

  sau_l2_tb_if bus (.clk(clk));

  // ==========================================================================
  // Design
  // ==========================================================================
  sau_l2 #(
      .Cfg  (L2FullCfg),
      .req_t(sau_l2_req_t),
      .rsp_t(sau_l2_rsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (bus.rst_n),
      .req_rst_ni     (bus.req_rst_n),
      .req_valid_i    (bus.req_valid),
      .req_ready_o    (bus.req_ready),
      .req_i          (bus.req),
      .rsp_valid_o    (bus.rsp_valid),
      .rsp_ready_i    (bus.rsp_ready),
      .rsp_o          (bus.rsp),
      .drain_req_i    (bus.drain_req),
      .drain_ack_o    (bus.drain_ack),
      .m_axi_awid_o   (bus.awid),
      .m_axi_awaddr_o (bus.awaddr),
      .m_axi_awlen_o  (bus.awlen),
      .m_axi_awsize_o (bus.awsize),
      .m_axi_awburst_o(bus.awburst),
      .m_axi_awlock_o (bus.awlock),
      .m_axi_awcache_o(bus.awcache),
      .m_axi_awprot_o (bus.awprot),
      .m_axi_awqos_o  (bus.awqos),
      .m_axi_awvalid_o(bus.awvalid),
      .m_axi_awready_i(bus.awready),
      .m_axi_wdata_o  (bus.wdata),
      .m_axi_wstrb_o  (bus.wstrb),
      .m_axi_wlast_o  (bus.wlast),
      .m_axi_wvalid_o (bus.wvalid),
      .m_axi_wready_i (bus.wready),
      .m_axi_bid_i    (bus.bid),
      .m_axi_bresp_i  (bus.bresp),
      .m_axi_bvalid_i (bus.bvalid),
      .m_axi_bready_o (bus.bready),
      .m_axi_arid_o   (bus.arid),
      .m_axi_araddr_o (bus.araddr),
      .m_axi_arlen_o  (bus.arlen),
      .m_axi_arsize_o (bus.arsize),
      .m_axi_arburst_o(bus.arburst),
      .m_axi_arlock_o (bus.arlock),
      .m_axi_arcache_o(bus.arcache),
      .m_axi_arprot_o (bus.arprot),
      .m_axi_arqos_o  (bus.arqos),
      .m_axi_arvalid_o(bus.arvalid),
      .m_axi_arready_i(bus.arready),
      .m_axi_rid_i    (bus.rid),
      .m_axi_rdata_i  (bus.rdata),
      .m_axi_rresp_i  (bus.rresp),
      .m_axi_rlast_i  (bus.rlast),
      .m_axi_rvalid_i (bus.rvalid),
      .m_axi_rready_o (bus.rready),
      .irq_o          (bus.irq),
      .psel_i         (bus.psel),
      .penable_i      (bus.penable),
      .pwrite_i       (bus.pwrite),
      .paddr_i        (bus.paddr),
      .pwdata_i       (bus.pwdata),
      .pstrb_i        (bus.pstrb),
      .pprot_i        (bus.pprot),
      .prdata_o       (bus.prdata),
      .pready_o       (bus.pready),
      .pslverr_o      (bus.pslverr)
  );

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    l2_env       env;
    l2_test      test;
    string       name;
    int unsigned seed;

    // Seed from +SEED when given, for simulators without a seed option
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", name)) name = "l2_smoke";

    env  = new(bus);
    test = create_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("test %s, seed %0d", name, seed);

    test.configure();
    env.start();
    test.run();
  end

endmodule
