// ============================================================================
// sau_dispatch_gate.sv
// Dispatcher top over the synthesized netlist
// ============================================================================
// Stands in for sau_dispatch in gate-level runs of the top-level testbench.
// The netlist has no parameters, so any configuration but the full size
// stops the elaboration.
module sau_dispatch
  import sau_dispatch_pkg::*;
#(
  parameter sau_dispatch_cfg_t Cfg     = DispatchFullCfg,
  parameter type               req_t   = sau_dispatch_req_t,
  parameter type               rsp_t   = sau_dispatch_rsp_t,
  parameter type               start_t = sau_dispatch_start_t,
  parameter type               done_t  = sau_dispatch_done_t,

  localparam int unsigned NumSrc = Cfg.num_src,
  localparam int unsigned NumAcc = Cfg.num_acc
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic [NumSrc-1:0] src_rst_ni,
  input logic [NumAcc-1:0] acc_rst_ni,
  input logic [ TimeW-1:0] time_i,

  // Request and response channels
  input  logic req_valid_i,
  output logic req_ready_o,
  input  req_t req_i,
  output logic rsp_valid_o,
  input  logic rsp_ready_i,
  output rsp_t rsp_o,

  // Accelerators
  output logic   [NumAcc-1:0] acc_start_valid_o,
  input  logic   [NumAcc-1:0] acc_start_ready_i,
  output start_t [NumAcc-1:0] acc_start_o,
  input  logic   [NumAcc-1:0] acc_done_valid_i,
  input  done_t  [NumAcc-1:0] acc_done_i,
  output logic                irq_o,

  // APB
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [11:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  input  logic [ 2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic        pready_o,
  output logic        pslverr_o
);

  if (Cfg != DispatchFullCfg) begin : g_bad_cfg
    $error("sau_dispatch_gate: the netlist is built at the full size only");
  end

  if ($bits(req_t) != $bits(sau_dispatch_req_t)) begin : g_bad_req_t
    $error("sau_dispatch_gate: the netlist takes the package request");
  end

  if ($bits(rsp_t) != $bits(sau_dispatch_rsp_t)) begin : g_bad_rsp_t
    $error("sau_dispatch_gate: the netlist gives the package response");
  end

  if ($bits(start_t) != $bits(sau_dispatch_start_t)) begin : g_bad_start_t
    $error("sau_dispatch_gate: the netlist gives the package offer");
  end

  if ($bits(done_t) != $bits(sau_dispatch_done_t)) begin : g_bad_done_t
    $error("sau_dispatch_gate: the netlist takes the package done");
  end

  sau_dispatch_netlist u_netlist (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .src_rst_ni       (src_rst_ni),
    .acc_rst_ni       (acc_rst_ni),
    .time_i           (time_i),
    .req_valid_i      (req_valid_i),
    .req_ready_o      (req_ready_o),
    .req_i            (req_i),
    .rsp_valid_o      (rsp_valid_o),
    .rsp_ready_i      (rsp_ready_i),
    .rsp_o            (rsp_o),
    .acc_start_valid_o(acc_start_valid_o),
    .acc_start_ready_i(acc_start_ready_i),
    .acc_start_o      (acc_start_o),
    .acc_done_valid_i (acc_done_valid_i),
    .acc_done_i       (acc_done_i),
    .irq_o            (irq_o),
    .psel_i           (psel_i),
    .penable_i        (penable_i),
    .pwrite_i         (pwrite_i),
    .paddr_i          (paddr_i),
    .pwdata_i         (pwdata_i),
    .pstrb_i          (pstrb_i),
    .pprot_i          (pprot_i),
    .prdata_o         (prdata_o),
    .pready_o         (pready_o),
    .pslverr_o        (pslverr_o)
  );

endmodule
