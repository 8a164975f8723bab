// ============================================================================
// tb_dispatch_reset.sv
// Dispatcher netlist leaves reset from unknown state
// ============================================================================
module tb_dispatch_reset;
  import sau_dispatch_pkg::*;

  // verilog_format: off
  localparam sau_dispatch_cfg_t Cfg         = DispatchFullCfg;
  localparam int unsigned       NumSrc      = Cfg.num_src;
  localparam int unsigned       NumAcc      = Cfg.num_acc;
  localparam int unsigned       ResetCycles = 4;
  localparam int unsigned       RunCycles   = 40;
  localparam realtime           Period      = 2.222ns;
  // verilog_format: on

  // ==========================================================================
  // Netlist and its ports
  // ==========================================================================
  logic                             clk;
  logic                             rst_n;
  logic                [NumSrc-1:0] src_rst_n;
  logic                [NumAcc-1:0] acc_rst_n;
  logic                [ TimeW-1:0] time_base;
  logic                             req_valid;
  logic                             req_ready;
  sau_dispatch_req_t                req;
  logic                             rsp_valid;
  logic                             rsp_ready;
  sau_dispatch_rsp_t                rsp;
  logic                [NumAcc-1:0] start_valid;
  logic                [NumAcc-1:0] start_ready;
  sau_dispatch_start_t [NumAcc-1:0] start;
  logic                [NumAcc-1:0] done_valid;
  sau_dispatch_done_t  [NumAcc-1:0] done;
  logic                             irq;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic                [      11:0] paddr;
  logic                [      31:0] pwdata;
  logic                [       3:0] pstrb;
  logic                [       2:0] pprot;
  logic                [      31:0] prdata;
  logic                             pready;
  logic                             pslverr;

  sau_dispatch_netlist u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .src_rst_ni       (src_rst_n),
    .acc_rst_ni       (acc_rst_n),
    .time_i           (time_base),
    .req_valid_i      (req_valid),
    .req_ready_o      (req_ready),
    .req_i            (req),
    .rsp_valid_o      (rsp_valid),
    .rsp_ready_i      (rsp_ready),
    .rsp_o            (rsp),
    .acc_start_valid_o(start_valid),
    .acc_start_ready_i(start_ready),
    .acc_start_o      (start),
    .acc_done_valid_i (done_valid),
    .acc_done_i       (done),
    .irq_o            (irq),
    .psel_i           (psel),
    .penable_i        (penable),
    .pwrite_i         (pwrite),
    .paddr_i          (paddr),
    .pwdata_i         (pwdata),
    .pstrb_i          (pstrb),
    .pprot_i          (pprot),
    .prdata_o         (prdata),
    .pready_o         (pready),
    .pslverr_o        (pslverr)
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

  task automatic check_known(input string phase);
    check(!$isunknown(req_ready), $sformatf("%s: req_ready_o = %b", phase, req_ready));
    check(!$isunknown(rsp_valid), $sformatf("%s: rsp_valid_o = %b", phase, rsp_valid));
    check(!$isunknown(start_valid), $sformatf("%s: acc_start_valid_o = %b", phase, start_valid));
    check(!$isunknown(irq), $sformatf("%s: irq_o = %b", phase, irq));
    check(!$isunknown(pready), $sformatf("%s: pready_o = %b", phase, pready));
    check(!$isunknown(pslverr), $sformatf("%s: pslverr_o = %b", phase, pslverr));
  endtask

  // ==========================================================================
  // Clock, time base and idle inputs
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  // The time base counts from the start, as the synchronization unit's does
  // while only the dispatcher is in reset.
  initial begin
    time_base = '0;
    forever begin
      @(posedge clk);
      time_base <= time_base + TimeW'(1);
    end
  end

  initial begin
    rst_n       = 1'b0;
    src_rst_n   = '1;
    acc_rst_n   = '1;
    req_valid   = 1'b0;
    req         = '0;
    rsp_ready   = 1'b1;
    start_ready = '1;
    done_valid  = '0;
    done        = '0;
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
    rst_n = 1'b1;

    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      if (cycle == 0) begin
        #(Period / 4);
      end else begin
        @(posedge clk);
        #(Period / 4);
      end
      check_known($sformatf("cycle R + %0d", cycle));
      check(rsp_valid == 1'b0, $sformatf("cycle R + %0d: response with no request", cycle));
      check(start_valid == '0, $sformatf("cycle R + %0d: offer with no job", cycle));
      check(irq == 1'b0, $sformatf("cycle R + %0d: interrupt with no event", cycle));
      if (cycle == 0) begin
        check(req_ready == 1'b0, "cycle R: request channel ready");
      end else begin
        check(req_ready == 1'b1, $sformatf("cycle R + %0d: idle request channel not ready", cycle));
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
