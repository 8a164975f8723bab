// ============================================================================
// sau_l2_bank.sv
// One L2 bank: tag pipeline, trackers and data path
// ============================================================================
module sau_l2_bank
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg  = L2FullCfg,
  parameter int unsigned Bank = 0,

  localparam int unsigned NumPorts = Cfg.num_ports
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  input logic [NumPorts-1:0] in_reset_i,

  // New requests from the ingress
  input  logic           new_valid_i,
  input  sau_l2_breq_t   new_req_i,
  output logic           new_accept_o,
  output sau_l2_hazard_t hazard_o,
  output sau_l2_hazard_t hazard_next_o,

  // Responses and ends
  output sau_l2_bout_t bout_o,
  output sau_l2_bout_t bout_next_o,
  output sau_l2_done_t done_o,

  // Invalidations
  output sau_l2_inv_t     [NumPorts-1:0] inv_o,
  input  logic            [NumPorts-1:0] inv_grant_i,
  input  sau_l2_inv_ack_t [NumPorts-1:0] inv_ack_i,

  // Memory port
  output sau_l2_fill_req_t  fill_req_o,
  input  logic              fill_req_ready_i,
  input  sau_l2_fill_beat_t fill_beat_i,
  output sau_l2_wb_t        wb_o,
  input  sau_l2_wb_done_t   wb_done_i,

  // Maintenance walker
  input  sau_l2_walk_t        walk_i,
  output logic                walk_ready_o,
  output sau_l2_walk_result_t walk_result_o,
  output logic                walk_busy_o,

  output sau_l2_events_t events_o
);

  localparam int unsigned Trackers = Cfg.trackers;
  localparam int unsigned Entries  = Cfg.park_entries;

  // ==========================================================================
  // Tag pipeline and trackers
  // ==========================================================================
  sau_l2_trk_view_t   [Trackers-1:0]              trk_view;
  sau_l2_entry_view_t [ Entries-1:0]              entry_view;
  logic               [ Entries-1:0][Entries-1:0] entry_older;
  sau_l2_fill_offer_t                             fill_offer;
  sau_l2_readmit_t                                readmit;
  logic                                           wb_free;
  logic                                           fill_take;
  logic                                           readmit_take;
  sau_l2_decide_t                                 decide;
  sau_l2_dreq_t                                   dreq;
  logic               [TrackerW-1:0]              fill_tracker;
  logic               [   LineW-1:0]              fill_data;

  // Ports in reset are handled by the ingress and the output queues
  logic                                           unused_in_reset;
  assign unused_in_reset = ^in_reset_i;

  sau_l2_tag #(
    .Cfg (Cfg),
    .Bank(Bank)
  ) u_tag (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .new_valid_i   (new_valid_i),
    .new_req_i     (new_req_i),
    .new_accept_o  (new_accept_o),
    .hazard_o      (hazard_o),
    .hazard_next_o (hazard_next_o),
    .walk_i        (walk_i),
    .walk_ready_o  (walk_ready_o),
    .walk_result_o (walk_result_o),
    .trk_view_i    (trk_view),
    .entry_view_i  (entry_view),
    .entry_older_i (entry_older),
    .fill_offer_i  (fill_offer),
    .readmit_i     (readmit),
    .wb_free_i     (wb_free),
    .fill_take_o   (fill_take),
    .readmit_take_o(readmit_take),
    .decide_o      (decide),
    .dreq_o        (dreq),
    .events_o      (events_o)
  );

  sau_l2_track #(
    .Cfg (Cfg),
    .Bank(Bank)
  ) u_track (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .trk_view_o      (trk_view),
    .entry_view_o    (entry_view),
    .entry_older_o   (entry_older),
    .fill_offer_o    (fill_offer),
    .readmit_o       (readmit),
    .wb_free_o       (wb_free),
    .fill_take_i     (fill_take),
    .readmit_take_i  (readmit_take),
    .decide_i        (decide),
    .hazard_i        (hazard_o),
    .hazard_next_i   (hazard_next_o),
    .fill_tracker_i  (fill_tracker),
    .fill_data_o     (fill_data),
    .fill_req_o      (fill_req_o),
    .fill_req_ready_i(fill_req_ready_i),
    .fill_beat_i     (fill_beat_i),
    .wb_done_i       (wb_done_i),
    .inv_o           (inv_o),
    .inv_grant_i     (inv_grant_i),
    .inv_ack_i       (inv_ack_i),
    .walk_busy_o     (walk_busy_o)
  );

  // ==========================================================================
  // Data path
  // ==========================================================================
  sau_l2_data #(
    .Cfg (Cfg),
    .Bank(Bank)
  ) u_data (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dreq_i        (dreq),
    .fill_tracker_o(fill_tracker),
    .fill_data_i   (fill_data),
    .bout_o        (bout_o),
    .done_o        (done_o),
    .wb_o          (wb_o)
  );

  // Response header of the next data-out cycle, from the data-read register
  always_comb begin
    bout_next_o             = '0;
    bout_next_o.valid       = dreq.valid && dreq.respond;
    bout_next_o.port        = dreq.port;
    bout_next_o.reset_epoch = dreq.reset_epoch;
    bout_next_o.is_line     = dreq.read_line;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fill_take, readmit_take, walk_ready_o, new_accept_o && new_valid_i}
  ))
  else $error("bank %0d: two sources admitted in one cycle", Bank);

  a_victim_with_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_o.valid |-> !$isunknown(
      wb_o.tracker
  ) && (32'(wb_o.tracker) < Trackers))
  else $error("bank %0d: victim line of an unknown tracker", Bank);
`endif

endmodule
