// ============================================================================
// sau_dispatch_tb_types_pkg.sv
// Port sample types shared by the model and the testbench
// ============================================================================
package sau_dispatch_tb_types_pkg;

  import sau_dispatch_pkg::*;

  // Full-size port widths; a smaller build uses the low entries
  localparam int unsigned MaxSrc    = 32;
  localparam int unsigned MaxAcc    = 4;
  localparam int unsigned ApbAddrW  = 12;
  localparam int unsigned ApbDataW  = 32;

  // ==========================================================================
  // Inputs of one cycle, rst_ni high
  // ==========================================================================
  typedef struct {
    logic [MaxSrc-1:0]   src_rst_n;
    logic [MaxAcc-1:0]   acc_rst_n;
    logic [TimeW-1:0]    time_base;
    logic                req_valid;
    sau_dispatch_req_t   req;
    logic                rsp_ready;
    logic [MaxAcc-1:0]   start_ready;
    logic [MaxAcc-1:0]   done_valid;
    sau_dispatch_done_t  done        [MaxAcc];
    logic                psel;
    logic                penable;
    logic                pwrite;
    logic [ApbAddrW-1:0] paddr;
    logic [ApbDataW-1:0] pwdata;
    logic [3:0]          pstrb;
  } dispatch_in_t;

  // ==========================================================================
  // Outputs of one cycle
  // ==========================================================================
  // A field is compared only where its valid (or an APB read access) is high.
  typedef struct {
    logic                req_ready;
    logic                rsp_valid;
    sau_dispatch_rsp_t   rsp;
    logic [MaxAcc-1:0]   start_valid;
    sau_dispatch_start_t start       [MaxAcc];
    logic                irq;
    logic [ApbDataW-1:0] prdata;
    logic                pready;
    logic                pslverr;
  } dispatch_out_t;

endpackage
