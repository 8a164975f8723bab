// ============================================================================
// tb_fabric.sv
// Fabric build top-level testbench
// ============================================================================
module tb_fabric;

  import sau_pkg::*;
  import sau_tb_types_pkg::*;
  import sau_fab_env_pkg::*;

  // ==========================================================================
  // Clock and signals
  // ==========================================================================
  // The clock starts high so that the first falling edge lies inside cycle 0.
  logic clk = 1'b1;
  always #5 clk = ~clk;

  logic                  rst_n = 1'b1;
  logic [NumSources-1:0] req_rst_n = '1;
  logic                  fab_req_valid = 1'b0;
  logic                  fab_req_ready;
  sau_fab_req_t          fab_req = '0;
  logic                  fab_rsp_valid;
  logic                  fab_rsp_ready = 1'b1;
  sau_fab_rsp_t          fab_rsp;
  logic [NumSources-1:0] drain_req;
  logic [NumSources-1:0] drain_ack = '0;
  logic                  frame_pulse = 1'b0;
  logic [TimeW-1:0]      time_base;
  logic [NumCores-1:0]   db_irq;
  logic                  sup_irq;
  logic                  starve;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [11:0]           paddr = '0;
  logic [31:0]           pwdata = '0;
  logic [3:0]            pstrb = '0;
  logic [2:0]            pprot = '0;
  logic [31:0]           prdata;
  logic                  pready;
  logic                  pslverr;

  // ==========================================================================
  // Design
  // ==========================================================================
  sau_fabric #(
    .Cfg   (TbCfg),
    .req_t (sau_req_t),
    .rsp_t (sau_rsp_t)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .req_rst_ni      (req_rst_n),
    .fab_req_valid_i (fab_req_valid),
    .fab_req_ready_o (fab_req_ready),
    .fab_req_i       (fab_req),
    .fab_rsp_valid_o (fab_rsp_valid),
    .fab_rsp_ready_i (fab_rsp_ready),
    .fab_rsp_o       (fab_rsp),
    .drain_req_o     (drain_req),
    .drain_ack_i     (drain_ack),
    .frame_pulse_i   (frame_pulse),
    .time_o          (time_base),
    .db_irq_o        (db_irq),
    .sup_irq_o       (sup_irq),
    .starve_o        (starve),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .pstrb_i         (pstrb),
    .pprot_i         (pprot),
    .prdata_o        (prdata),
    .pready_o        (pready),
    .pslverr_o       (pslverr)
  );

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  sau_fab_env env;

  function automatic sau_fab_in_t sample_in();
    sau_fab_in_t in;
    in.rst_n       = rst_n;
    in.req_rst_n   = req_rst_n;
    in.req_valid   = fab_req_valid;
    in.req         = fab_req;
    in.rsp_ready   = fab_rsp_ready;
    in.drain_ack   = drain_ack;
    in.frame_pulse = frame_pulse;
    in.psel        = psel;
    in.penable     = penable;
    in.pwrite      = pwrite;
    in.paddr       = paddr;
    in.pwdata      = pwdata;
    in.pstrb       = pstrb;
    return in;
  endfunction

  function automatic sau_fab_out_t sample_out();
    sau_fab_out_t out;
    out.req_ready = fab_req_ready;
    out.rsp_valid = fab_rsp_valid;
    out.rsp       = fab_rsp;
    out.drain_req = drain_req;
    out.time_base = time_base;
    out.db_irq    = db_irq;
    out.sup_irq   = sup_irq;
    out.starve    = starve;
    out.prdata    = prdata;
    out.pready    = pready;
    out.pslverr   = pslverr;
    return out;
  endfunction

  task automatic apply();
    rst_n         = env.drive.rst_n;
    req_rst_n     = env.drive.req_rst_n;
    fab_req_valid = env.drive.req_valid;
    fab_req       = env.drive.req;
    fab_rsp_ready = env.drive.rsp_ready;
    drain_ack     = env.drive.drain_ack;
    frame_pulse   = env.drive.frame_pulse;
    psel          = env.drive.psel;
    penable       = env.drive.penable;
    pwrite        = env.drive.pwrite;
    paddr         = env.drive.paddr;
    pwdata        = env.drive.pwdata;
    pstrb         = env.drive.pstrb;
    pprot         = 3'($urandom());
  endtask

  // Inputs change one time unit after the rising edge and every port is
  // sampled at the falling edge.
  initial begin
    forever begin
      @(negedge clk);
      if (env == null) continue;
      env.tick(sample_in(), sample_out());
      if (env.finished) begin
        env.finish();
        $finish;
      end
      @(posedge clk);
      #1;
      apply();
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    sau_fab_test test;
    string       name;
    int unsigned seed;

    if (!TbCfg.fabric) $fatal(1, "SAU_TB_CFG names a cluster configuration");

    // Seed from +SEED when given, for simulators without a seed option
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", name)) name = "fab_smoke";

    env  = new();
    test = create_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("test %s, seed %0d", name, seed);

    // The block reset falls one time unit after start, so that the
    // asynchronous reset sees an edge in two-state simulation too.
    env.start();
    #1;
    apply();

    test.run();
    env.finished = 1;
  end

endmodule
