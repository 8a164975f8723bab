// ============================================================================
// sau_dispatch_if.sv
// Job dispatcher testbench ports and clocking block
// ============================================================================
interface sau_dispatch_if (
    input logic clk
);

  import sau_dispatch_pkg::*;
  import sau_dispatch_tb_types_pkg::*;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                               rst_n;
  logic                [  MaxSrc-1:0] src_rst_n;
  logic                [  MaxAcc-1:0] acc_rst_n;
  logic                [   TimeW-1:0] time_base;
  logic                               req_valid;
  logic                               req_ready;
  sau_dispatch_req_t                  req;
  logic                               rsp_valid;
  logic                               rsp_ready;
  sau_dispatch_rsp_t                  rsp;
  logic                [  MaxAcc-1:0] start_valid;
  logic                [  MaxAcc-1:0] start_ready;
  sau_dispatch_start_t [  MaxAcc-1:0] start;
  logic                [  MaxAcc-1:0] done_valid;
  sau_dispatch_done_t  [  MaxAcc-1:0] done;
  logic                               irq;
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic                [ApbAddrW-1:0] paddr;
  logic                [ApbDataW-1:0] pwdata;
  logic                [         3:0] pstrb;
  logic                [         2:0] pprot;
  logic                [ApbDataW-1:0] prdata;
  logic                               pready;
  logic                               pslverr;

  // ==========================================================================
  // Clocking block
  // ==========================================================================
  // Every port is sampled just before the edge that ends its cycle, and the
  // testbench drives the next cycle one time unit after that edge.
  clocking cb @(posedge clk);
    default input #1step output #1;
    inout rst_n;
    inout src_rst_n;
    inout acc_rst_n;
    inout time_base;
    inout req_valid;
    inout req;
    inout rsp_ready;
    inout start_ready;
    inout done_valid;
    inout done;
    inout psel;
    inout penable;
    inout pwrite;
    inout paddr;
    inout pwdata;
    inout pstrb;
    inout pprot;
    input req_ready;
    input rsp_valid;
    input rsp;
    input start_valid;
    input start;
    input irq;
    input prdata;
    input pready;
    input pslverr;
  endclocking

endinterface
