// ============================================================================
// tb_layout_reset.sv
// Netlist leaves reset from unknown state
// ============================================================================
module tb_layout_reset;
  import sau_pkg::*;

  localparam sau_cfg_t    Cfg         = SauLayoutCfg;
  localparam int unsigned NumReq      = Cfg.num_req;
  localparam int unsigned NumBanks    = Cfg.num_lock_banks;
  localparam int unsigned NumCores    = Cfg.num_cores;
  localparam int unsigned QuietCycles = Cfg.drain_quiet_cycles;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles   = 40;
  localparam realtime     Period      = 2.222ns;

  // ==========================================================================
  // Netlist and its ports
  // ==========================================================================
  logic                       clk;
  logic                       rst_n;
  logic       [ NumReq-1:0]   req_rst_n;
  logic       [ NumReq-1:0]   req_valid;
  logic       [ NumReq-1:0]   req_ready;
  sau_req_t   [ NumReq-1:0]   req;
  logic       [ NumReq-1:0]   rsp_valid;
  sau_rsp_t   [ NumReq-1:0]   rsp;
  sau_bcast_t [NumBanks-1:0]  bcast;
  logic       [ NumReq-1:0]   drain_req;
  logic       [ NumReq-1:0]   drain_ack;
  logic                       frame_pulse;
  logic       [   TimeW-1:0]  time_base;
  logic       [NumCores-1:0]  db_irq;
  logic                       sup_irq;
  logic                       starve;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic       [         11:0] paddr;
  logic       [         31:0] pwdata;
  logic       [          3:0] pstrb;
  logic       [          2:0] pprot;
  logic       [         31:0] prdata;
  logic                       pready;
  logic                       pslverr;

  sau_cluster_layout u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .req_rst_ni   (req_rst_n),
    .req_valid_i  (req_valid),
    .req_ready_o  (req_ready),
    .req_i        (req),
    .rsp_valid_o  (rsp_valid),
    .rsp_o        (rsp),
    .bcast_o      (bcast),
    .drain_req_o  (drain_req),
    .drain_ack_i  (drain_ack),
    .frame_pulse_i(frame_pulse),
    .time_o       (time_base),
    .db_irq_o     (db_irq),
    .sup_irq_o    (sup_irq),
    .starve_o     (starve),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned passed;
  int unsigned failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  function automatic logic [NumBanks-1:0] bcast_valid();
    for (int bank = 0; bank < NumBanks; bank++) begin
      bcast_valid[bank] = bcast[bank].valid;
    end
  endfunction

  task automatic check_known(input string phase);
    check(!$isunknown(req_ready), $sformatf("%s: req_ready_o = %b", phase, req_ready));
    check(!$isunknown(rsp_valid), $sformatf("%s: rsp_valid_o = %b", phase, rsp_valid));
    check(!$isunknown(bcast_valid()), $sformatf("%s: bcast_o valid = %b", phase, bcast_valid()));
    check(!$isunknown(drain_req), $sformatf("%s: drain_req_o = %b", phase, drain_req));
    check(!$isunknown(db_irq), $sformatf("%s: db_irq_o = %b", phase, db_irq));
    check(!$isunknown(sup_irq), $sformatf("%s: sup_irq_o = %b", phase, sup_irq));
    check(!$isunknown(starve), $sformatf("%s: starve_o = %b", phase, starve));
    check(!$isunknown(pready), $sformatf("%s: pready_o = %b", phase, pready));
    check(!$isunknown(pslverr), $sformatf("%s: pslverr_o = %b", phase, pslverr));
    check(!$isunknown(time_base), $sformatf("%s: time_o = %h", phase, time_base));
  endtask

  // ==========================================================================
  // Clock and idle inputs
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  initial begin
    rst_n       = 1'b0;
    req_rst_n   = '0;
    req_valid   = '0;
    req         = '0;
    drain_ack   = '0;
    frame_pulse = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Outputs are sampled a quarter period after the edge, clear of the
  // release edge and of the cell models' zero-delay updates.
  initial begin
    passed = 0;
    failed = 0;

    // Reset held from time zero, state unknown
    repeat (ResetCycles) @(posedge clk);
    #(Period / 4);
    check_known("in reset");

    // Release between edges, in cycle R
    rst_n     = 1'b1;
    req_rst_n = '1;

    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      if (cycle == 0) begin
        #(Period / 4);
      end else begin
        @(posedge clk);
        #(Period / 4);
      end
      check_known($sformatf("cycle R + %0d", cycle));
      check(rsp_valid == '0, $sformatf("cycle R + %0d: response with no request", cycle));
      check(bcast_valid() == '0, $sformatf("cycle R + %0d: broadcast with no lock", cycle));
      check(db_irq == '0, $sformatf("cycle R + %0d: doorbell interrupt", cycle));
      check(time_base == TimeW'(cycle),
            $sformatf("cycle R + %0d: time_o = %0d", cycle, time_base));
      if (cycle == 0) begin
        check(req_ready == '0, "cycle R: a port is ready");
      end else begin
        check(req_ready == '1, $sformatf("cycle R + %0d: an idle port is not ready", cycle));
      end
      if (cycle < QuietCycles) begin
        check(drain_req == '0, $sformatf("cycle R + %0d: drain request in the quiet cycles", cycle));
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
