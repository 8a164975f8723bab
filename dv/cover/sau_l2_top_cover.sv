// ============================================================================
// sau_l2_top_cover.sv
// Shared L2 output queue, reset and drain cover points
// ============================================================================
module sau_l2_top_cover
  import sau_l2_pkg::*;
  import sau_l2_env_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg = L2FullCfg,

  localparam int unsigned Ports = Cfg.num_ports,
  localparam int unsigned Banks = Cfg.num_banks
) (
  input logic clk_i,
  input logic rst_ni,

  // Ports
  input logic [Ports-1:0] req_valid_i,
  input logic [Ports-1:0] req_ready_i,
  input logic [Ports-1:0] rsp_valid_i,
  input logic [Ports-1:0] rsp_ready_i,
  input sau_l2_rsp_t [Ports-1:0] rsp_i,
  input logic [Ports-1:0] drain_req_i,
  input logic [Ports-1:0] drain_ack_i,

  // Unit connections
  input logic         [Ports-1:0]                       in_reset_i,
  input logic         [Ports-1:0][ResetEpochW-1:0]      reset_epoch_i,
  input logic         [Ports-1:0]                       reserve_i,
  input logic         [Ports-1:0]                       store_hs_i,
  input logic         [Ports-1:0][            1:0][2:0] discard_i,
  input sau_l2_bout_t [Banks-1:0]                       bout_i,
  input sau_l2_done_t [Banks-1:0]                       done_i
);

  l2_top_coverage   top_cov;
  l2_reset_coverage reset_cov;

  initial begin
    top_cov   = new();
    reset_cov = new();
  end

  final begin
    top_cov.report();
    reset_cov.report();
  end

  // ==========================================================================
  // Per-port counts
  // ==========================================================================
  // Queued requests run from the handshake to the admission, beats from
  // the response's entry to their acceptance, and stores from the
  // handshake to the end or discard that the drain counts.
  int               queued           [Ports];
  int               beats            [Ports];
  int               stores           [Ports];
  logic [Ports-1:0] in_reset_q;
  logic [Ports-1:0] drain_req_q;
  logic [Ports-1:0] drain_waiting;
  logic [Ports-1:0] drain_judged;
  logic [Ports-1:0] drain_falling;
  logic [Ports-1:0] drain_had_stores;
  logic [Ports-1:0] drain_abandoned;
  logic [Ports-1:0] queue_full_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (queued[p]) begin
        queued[p] = 0;
        beats[p]  = 0;
        stores[p] = 0;
      end
      in_reset_q       = '0;
      drain_req_q      = '0;
      drain_waiting    = '0;
      drain_judged     = '0;
      drain_falling    = '0;
      drain_had_stores = '0;
      drain_abandoned  = '0;
      queue_full_q     = '0;
    end else begin
      sample_banks();
      sample_resets();
      sample_drains();
      count();
    end
  end

  // ==========================================================================
  // Sampling
  // ==========================================================================
  task automatic sample_banks();
    for (int p = 0; p < Ports; p++) begin
      bit all_banks = 1;
      for (int b = 0; b < Banks; b++) if (!(bout_i[b].valid && bout_i[b].port == PortW'(p))) all_banks = 0;
      if (all_banks) top_cov.l2_queue_cg.sample(L2_QUEUE_FOUR_BANKS);
      if (rsp_valid_i[p] && rsp_ready_i[p])
        top_cov.l2_response_cg.sample(sau_l2_kind_e'(rsp_i[p].kind), sau_l2_status_e'(rsp_i[p].status));
    end
  endtask

  task automatic sample_resets();
    for (int p = 0; p < Ports; p++) begin
      if (in_reset_i[p] && !in_reset_q[p]) begin
        if (queued[p] > 0) reset_cov.l2_port_reset_cg.sample(L2_STATE_QUEUED);
        if (beats[p] > 0) reset_cov.l2_port_reset_cg.sample(L2_STATE_OUTPUT);
      end
    end
    in_reset_q = in_reset_i;
  endtask

  // A drain is judged by the stores counted at the end of its rise cycle,
  // which are the ones it waits for. The count of that cycle is read in the
  // cycle after, before it moves on. The L2 registers the request, so a drain
  // can still be acknowledged in the first two cycles of a low request, and
  // it is abandoned only once both have passed.
  task automatic sample_drains();
    for (int p = 0; p < Ports; p++) begin
      bit ack = drain_ack_i[p];
      if (drain_falling[p]) begin
        if (ack) begin
          acknowledged(p, 1'b1);
        end else begin
          top_cov.l2_drain_cg.sample(L2_DRAIN_ABANDONED);
          drain_abandoned[p] = 1'b1;
        end
        drain_falling[p] = 1'b0;
        ack              = 1'b0;
      end
      if (drain_waiting[p] && !drain_judged[p]) begin
        drain_had_stores[p] = stores[p] > 0;
        drain_judged[p]     = 1'b1;
      end
      if (drain_waiting[p] && drain_judged[p]) begin
        if (ack) begin
          acknowledged(p, !drain_req_i[p]);
          drain_waiting[p] = 1'b0;
        end else if (!drain_req_i[p]) begin
          drain_falling[p] = 1'b1;
          drain_waiting[p] = 1'b0;
        end
      end
      if (drain_req_i[p] && !drain_req_q[p]) begin
        drain_waiting[p] = 1'b1;
        drain_judged[p]  = 1'b0;
      end
    end
    drain_req_q = drain_req_i;
  endtask

  task automatic acknowledged(int p, bit request_low);
    top_cov.l2_drain_cg.sample(drain_had_stores[p] ? L2_DRAIN_STORES : L2_DRAIN_NO_STORES);
    if (drain_abandoned[p]) top_cov.l2_drain_cg.sample(L2_DRAIN_AFTER_ABANDON);
    if (request_low) top_cov.l2_drain_cg.sample(L2_DRAIN_AFTER_FALL);
    drain_abandoned[p] = 1'b0;
  endtask

  // Responses enter their output queue at the end of the data-out cycle
  // unless the port is in reset or the response is of an older epoch.
  task automatic count();
    for (int p = 0; p < Ports; p++) begin
      int ended = 0;
      int entered = 0;
      for (int b = 0; b < Banks; b++) begin
        if (done_i[b].valid && done_i[b].store && done_i[b].port == PortW'(p)) ended++;
        if (bout_i[b].valid && bout_i[b].port == PortW'(p) && bout_i[b].reset_epoch == reset_epoch_i[p])
          entered += bout_i[b].is_line ? BeatsPerLine : 1;
      end
      stores[p] = stores[p] + int'(store_hs_i[p]) - ended - int'(discard_i[p][0]) - int'(discard_i[p][1]);
      if (in_reset_i[p]) begin
        queued[p] = 0;
        beats[p]  = 0;
      end else begin
        queued[p] = queued[p] + int'(req_valid_i[p] && req_ready_i[p]) - int'(reserve_i[p]);
        beats[p]  = beats[p] + entered - int'(rsp_valid_i[p] && rsp_ready_i[p] && rsp_i[p].kind != L2_RSP_INV);
      end
      if (beats[p] >= Cfg.out_queue_beats && !queue_full_q[p]) top_cov.l2_queue_cg.sample(L2_QUEUE_FULL);
      queue_full_q[p] = beats[p] >= Cfg.out_queue_beats;
    end
  endtask

endmodule
