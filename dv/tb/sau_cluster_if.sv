// ============================================================================
// sau_cluster_if.sv
// Cluster top signals for the testbench
// ============================================================================
interface sau_cluster_if (
  input logic clk
);

  import sau_pkg::*;
  import sau_tb_types_pkg::*;

  // Resets
  logic                      rst_n;
  logic [NumReq-1:0]         req_rst_n;

  // Request and response ports
  logic [NumReq-1:0]         req_valid;
  logic [NumReq-1:0]         req_ready;
  sau_req_t [NumReq-1:0]     req;
  logic [NumReq-1:0]         rsp_valid;
  sau_rsp_t [NumReq-1:0]     rsp;

  // Broadcast, drain and frame
  sau_bcast_t [NumBanks-1:0] bcast;
  logic [NumReq-1:0]         drain_req;
  logic [NumReq-1:0]         drain_ack;
  logic                      frame_pulse;
  logic [TimeW-1:0]          time_base;

  // Interrupts
  logic [NumCores-1:0]       db_irq;
  logic                      sup_irq;
  logic                      starve;

  // APB
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [11:0]               paddr;
  logic [31:0]               pwdata;
  logic [3:0]                pstrb;
  logic [2:0]                pprot;
  logic [31:0]               prdata;
  logic                      pready;
  logic                      pslverr;

endinterface
