// ============================================================================
// l2_bank_if.sv
// Signals between the L2 bank testbench and the bank
// ============================================================================
interface l2_bank_if;

  import sau_l2_pkg::*;

  // Sized for the full block; a smaller bank uses the low ports
  localparam int unsigned MaxPorts = 20;

  logic                                 clk;
  logic                                 rst_n;
  logic                [MaxPorts-1:0]   in_reset;

  // Ingress
  logic                                 new_valid;
  sau_l2_breq_t                         new_req;
  logic                                 new_accept;
  sau_l2_hazard_t                       hazard;

  // Responses
  sau_l2_bout_t                         bout;
  sau_l2_done_t                         done;
  sau_l2_inv_t         [MaxPorts-1:0]   inv;
  logic                [MaxPorts-1:0]   inv_grant;
  sau_l2_inv_ack_t     [MaxPorts-1:0]   inv_ack;

  // Memory port
  sau_l2_fill_req_t                     fill_req;
  logic                                 fill_req_ready;
  sau_l2_fill_beat_t                    fill_beat;
  sau_l2_wb_t                           wb;
  sau_l2_wb_done_t                      wb_done;

  // Walker
  sau_l2_walk_t                         walk;
  logic                                 walk_ready;
  sau_l2_walk_result_t                  walk_result;
  logic                                 walk_busy;

  sau_l2_events_t                       events;

endinterface
