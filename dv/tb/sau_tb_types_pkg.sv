// ============================================================================
// sau_tb_types_pkg.sv
// Cycle snapshots shared by testbench and model
// ============================================================================
`ifndef SAU_TB_CFG
`define SAU_TB_CFG SauClusterCfg
`endif

package sau_tb_types_pkg;

  import sau_pkg::*;

  // ==========================================================================
  // Testbench configuration
  // ==========================================================================
  localparam sau_cfg_t    TbCfg    = `SAU_TB_CFG;
  localparam int unsigned NumReq   = TbCfg.num_req;
  localparam int unsigned NumCores = TbCfg.num_cores;
  localparam int unsigned NumBanks = TbCfg.num_lock_banks;

  // ==========================================================================
  // Snapshots of one cycle, by build size
  // ==========================================================================
  class sau_snapshot #(sau_cfg_t Cfg = TbCfg);

    // Inputs of the cluster top
    typedef struct packed {
      logic                                    rst_n;
      logic [Cfg.num_req-1:0]                  req_rst_n;
      logic [Cfg.num_req-1:0]                  req_valid;
      sau_req_t [Cfg.num_req-1:0]              req;
      logic [Cfg.num_req-1:0]                  drain_ack;
      logic                                    frame_pulse;
      logic                                    psel;
      logic                                    penable;
      logic                                    pwrite;
      logic [11:0]                             paddr;
      logic [31:0]                             pwdata;
      logic [3:0]                              pstrb;
    } ports_in_t;

    // Outputs of the cluster top
    typedef struct packed {
      logic [Cfg.num_req-1:0]                  req_ready;
      logic [Cfg.num_req-1:0]                  rsp_valid;
      sau_rsp_t [Cfg.num_req-1:0]              rsp;
      sau_bcast_t [Cfg.num_lock_banks-1:0]     bcast;
      logic [Cfg.num_req-1:0]                  drain_req;
      logic [TimeW-1:0]                        time_base;
      logic [Cfg.num_cores-1:0]                db_irq;
      logic                                    sup_irq;
      logic                                    starve;
      logic [31:0]                             prdata;
      logic                                    pready;
      logic                                    pslverr;
    } ports_out_t;

    // Inputs of the fabric top
    typedef struct packed {
      logic                                    rst_n;
      logic [Cfg.num_req-1:0]                  req_rst_n;
      logic                                    req_valid;
      sau_fab_req_t                            req;
      logic                                    rsp_ready;
      logic [Cfg.num_req-1:0]                  drain_ack;
      logic                                    frame_pulse;
      logic                                    psel;
      logic                                    penable;
      logic                                    pwrite;
      logic [11:0]                             paddr;
      logic [31:0]                             pwdata;
      logic [3:0]                              pstrb;
    } channel_in_t;

    // Outputs of the fabric top
    typedef struct packed {
      logic                                    req_ready;
      logic                                    rsp_valid;
      sau_fab_rsp_t                            rsp;
      logic [Cfg.num_req-1:0]                  drain_req;
      logic [TimeW-1:0]                        time_base;
      logic [Cfg.num_cores-1:0]                db_irq;
      logic                                    sup_irq;
      logic                                    starve;
      logic [31:0]                             prdata;
      logic                                    pready;
      logic                                    pslverr;
    } channel_out_t;

  endclass

  typedef sau_snapshot#(TbCfg)::ports_in_t    sau_cycle_in_t;
  typedef sau_snapshot#(TbCfg)::ports_out_t   sau_cycle_out_t;
  typedef sau_snapshot#(TbCfg)::channel_in_t  sau_fab_in_t;
  typedef sau_snapshot#(TbCfg)::channel_out_t sau_fab_out_t;

endpackage
