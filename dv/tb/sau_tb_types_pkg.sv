// ============================================================================
// sau_tb_types_pkg.sv
// Cycle snapshots shared by testbench and model
// ============================================================================
package sau_tb_types_pkg;

  import sau_pkg::*;

  localparam int unsigned NumReq   = 20;
  localparam int unsigned NumCores = 16;
  localparam int unsigned NumBanks = 4;

  // Inputs of the cluster top in one cycle
  typedef struct packed {
    logic                              rst_n;
    logic [NumReq-1:0]                 req_rst_n;
    logic [NumReq-1:0]                 req_valid;
    sau_req_t [NumReq-1:0]             req;
    logic [NumReq-1:0]                 drain_ack;
    logic                              frame_pulse;
    logic                              psel;
    logic                              penable;
    logic                              pwrite;
    logic [11:0]                       paddr;
    logic [31:0]                       pwdata;
    logic [3:0]                        pstrb;
  } sau_cycle_in_t;

  // Outputs of the cluster top in one cycle
  typedef struct packed {
    logic [NumReq-1:0]                 req_ready;
    logic [NumReq-1:0]                 rsp_valid;
    sau_rsp_t [NumReq-1:0]             rsp;
    sau_bcast_t [NumBanks-1:0]         bcast;
    logic [NumReq-1:0]                 drain_req;
    logic [NumCores-1:0]               db_irq;
    logic                              sup_irq;
    logic                              starve;
    logic [31:0]                       prdata;
    logic                              pready;
    logic                              pslverr;
  } sau_cycle_out_t;

endpackage
