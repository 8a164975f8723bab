// ============================================================================
// sau_l2_tb_if.sv
// Shared L2 testbench ports and clocking block
// ============================================================================
interface sau_l2_tb_if (
    input logic clk
);

  import sau_l2_pkg::*;

  localparam int unsigned Ports = 20;

  // ==========================================================================
  // Requesters
  // ==========================================================================
  logic                           rst_n;
  logic        [   Ports-1:0]     req_rst_n;
  logic        [   Ports-1:0]     req_valid;
  logic        [   Ports-1:0]     req_ready;
  sau_l2_req_t [   Ports-1:0]     req;
  logic        [   Ports-1:0]     rsp_valid;
  logic        [   Ports-1:0]     rsp_ready;
  sau_l2_rsp_t [   Ports-1:0]     rsp;
  logic        [   Ports-1:0]     drain_req;
  logic        [   Ports-1:0]     drain_ack;

  // ==========================================================================
  // Memory port
  // ==========================================================================
  logic        [  AxiIdW-1:0]     awid;
  logic        [AxiAddrW-1:0]     awaddr;
  logic        [         7:0]     awlen;
  logic        [         2:0]     awsize;
  logic        [         1:0]     awburst;
  logic                           awlock;
  logic        [         3:0]     awcache;
  logic        [         2:0]     awprot;
  logic        [         3:0]     awqos;
  logic                           awvalid;
  logic                           awready;
  logic        [AxiDataW-1:0]     wdata;
  logic        [        15:0]     wstrb;
  logic                           wlast;
  logic                           wvalid;
  logic                           wready;
  logic        [  AxiIdW-1:0]     bid;
  logic        [         1:0]     bresp;
  logic                           bvalid;
  logic                           bready;
  logic        [  AxiIdW-1:0]     arid;
  logic        [AxiAddrW-1:0]     araddr;
  logic        [         7:0]     arlen;
  logic        [         2:0]     arsize;
  logic        [         1:0]     arburst;
  logic                           arlock;
  logic        [         3:0]     arcache;
  logic        [         2:0]     arprot;
  logic        [         3:0]     arqos;
  logic                           arvalid;
  logic                           arready;
  logic        [  AxiIdW-1:0]     rid;
  logic        [AxiDataW-1:0]     rdata;
  logic        [         1:0]     rresp;
  logic                           rlast;
  logic                           rvalid;
  logic                           rready;

  // ==========================================================================
  // Registers and interrupt
  // ==========================================================================
  logic                           irq;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic        [ApbAddrW-1:0]     paddr;
  logic        [        31:0]     pwdata;
  logic        [         3:0]     pstrb;
  logic        [         2:0]     pprot;
  logic        [        31:0]     prdata;
  logic                           pready;
  logic                           pslverr;

  // ==========================================================================
  // Clocking block
  // ==========================================================================
  // Every port is sampled just before the edge that ends its cycle, and the
  // testbench drives the next cycle one time unit after that edge.
  clocking cb @(posedge clk);
    default input #1step output #1;
    inout rst_n;
    inout req_rst_n;
    inout req_valid;
    inout req;
    inout rsp_ready;
    inout drain_req;
    inout awready;
    inout wready;
    inout bid;
    inout bresp;
    inout bvalid;
    inout arready;
    inout rid;
    inout rdata;
    inout rresp;
    inout rlast;
    inout rvalid;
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
    input drain_ack;
    input awid;
    input awaddr;
    input awlen;
    input awsize;
    input awburst;
    input awlock;
    input awcache;
    input awprot;
    input awqos;
    input awvalid;
    input wdata;
    input wstrb;
    input wlast;
    input wvalid;
    input bready;
    input arid;
    input araddr;
    input arlen;
    input arsize;
    input arburst;
    input arlock;
    input arcache;
    input arprot;
    input arqos;
    input arvalid;
    input rready;
    input irq;
    input prdata;
    input pready;
    input pslverr;
  endclocking

endinterface
