// ============================================================================
// sau_l2_bank_cover.sv
// Shared L2 bank cover points
// ============================================================================
module sau_l2_bank_cover
  import sau_l2_pkg::*;
  import sau_l2_env_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg  = L2FullCfg,
  parameter int unsigned Bank = 0,

  localparam int unsigned Ports    = Cfg.num_ports,
  localparam int unsigned Cores    = Cfg.num_cores,
  localparam int unsigned Trackers = Cfg.trackers,
  localparam int unsigned Entries  = Cfg.park_entries,
  // Stages from admission to the decision
  localparam int unsigned ToDecide = 3
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [Ports-1:0] in_reset_i,

  input logic         new_valid_i,
  input sau_l2_breq_t new_req_i,
  input logic         new_accept_i,

  input sau_l2_trk_view_t   [Trackers-1:0] trk_view_i,
  input sau_l2_entry_view_t [ Entries-1:0] entry_view_i,
  input sau_l2_decide_t                    decide_i,
  input sau_l2_dreq_t                      dreq_i,

  input sau_l2_bout_t      bout_i,
  input sau_l2_wb_t        wb_i,
  input sau_l2_wb_done_t   wb_done_i,
  input sau_l2_fill_beat_t fill_beat_i,
  input sau_l2_events_t    events_i
);

  l2_bank_coverage  bank_cov;
  l2_reset_coverage reset_cov;

  initial begin
    bank_cov  = new();
    reset_cov = new();
  end

  // Groups are reported once, for all banks
  final if (Bank == 0) bank_cov.report();

  // ==========================================================================
  // State kept between cycles
  // ==========================================================================
  logic       [  Ports-1:0]               in_reset_q;
  logic       [  Ports-1:0][ToDecide-1:0] admitted_q;
  logic                                   miss_q;
  l2_access_e                             miss_access_q;
  logic       [Entries-1:0]               chained_q;
  logic       [Entries-1:0][   PortW-1:0] entry_port_q;
  logic                                   park_full_q;
  logic                                   trackers_busy_q;

  function automatic bit all_trackers_busy();
    for (int t = 0; t < Trackers; t++) if (!trk_view_i[t].valid) return 0;
    return 1;
  endfunction

  function automatic bit park_buffer_full();
    for (int e = 0; e < Entries; e++) if (!entry_view_i[e].valid) return 0;
    return 1;
  endfunction

  function automatic bit parked_of(int unsigned port);
    for (int e = 0; e < Entries; e++) if (entry_view_i[e].valid && entry_port_q[e] == PortW'(port)) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // Sampling
  // ==========================================================================
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      in_reset_q      = '0;
      admitted_q      = '0;
      miss_q          = 1'b0;
      chained_q       = '0;
      park_full_q     = 1'b0;
      trackers_busy_q = 1'b0;
    end else begin
      sample_access();
      sample_park();
      sample_trackers();
      sample_resources();
      sample_port_resets();
    end
  end

  // Hits and misses
  // A miss is taken from the decision that takes its fill tracker and
  // counted when the miss event follows in the next cycle. A hit is read
  // from the data-read stage in the cycle of its hit event.
  task automatic sample_access();
    if (miss_q && events_i.miss) bank_cov.l2_access_cg.sample(miss_access_q, L2_OUTCOME_MISS);
    if (events_i.hit && dreq_i.valid && dreq_i.perform && dreq_i.respond && !dreq_i.fill && dreq_i.status == L2_ST_OK)
      bank_cov.l2_access_cg.sample(l2_access_of(dreq_i.op, dreq_i.size64), L2_OUTCOME_HIT);

    miss_q = decide_i.take[0].valid && !decide_i.take[0].walk && decide_i.take[0].kind == L2_TRK_FILL &&
        decide_i.park.park;
    miss_access_q = l2_access_of(decide_i.park.req.op, decide_i.park.req.size64);
  endtask

  // Park kinds and re-admissions
  task automatic sample_park();
    sau_l2_park_t park = decide_i.park;
    if (park.park) begin
      case (park.wait_kind)
        L2_WAIT_TRACKER: bank_cov.l2_park_cg.sample(L2_PARK_TRACKER);
        L2_WAIT_FREE:    bank_cov.l2_park_cg.sample(L2_PARK_FREE);
        L2_WAIT_ENTRY:   bank_cov.l2_park_cg.sample(L2_PARK_ENTRY);
        default:         ;
      endcase
    end
    if (park.readmitted && chained_q[park.entry]) bank_cov.l2_park_cg.sample(L2_PARK_READMIT_CHAINED);
    if (park.readmitted && (park.park || !park.leave)) bank_cov.l2_park_cg.sample(L2_PARK_AGAIN);
    if (park.park) begin
      chained_q[park.entry]    = park.wait_kind == L2_WAIT_ENTRY;
      entry_port_q[park.entry] = park.req.port;
    end
  endtask

  // Invalidating and walker trackers
  task automatic sample_trackers();
    sau_l2_trk_take_t first = decide_i.take[0];
    sau_l2_trk_take_t victim = decide_i.take[1];
    sau_l2_breq_t     req = decide_i.park.req;

    if (first.valid && !first.walk && first.kind == L2_TRK_INV && decide_i.park.park) begin
      if (req.op != L2_WRITE) bank_cov.l2_inv_cg.sample(L2_INV_ATOMIC);
      else if (32'(req.port) >= Cores) bank_cov.l2_inv_cg.sample(L2_INV_WRITE_ACCELERATOR);
      else if (req.keep) bank_cov.l2_inv_cg.sample(L2_INV_WRITE_KEEP);
      else bank_cov.l2_inv_cg.sample(L2_INV_WRITE_NO_KEEP);
    end
    if (victim.valid && victim.kind == L2_TRK_EVICT && victim.sharers != '0) bank_cov.l2_inv_cg.sample(L2_INV_VICTIM);

    for (int i = 0; i < 2; i++) begin
      sau_l2_trk_take_t take = decide_i.take[i];
      l2_walk_e         kind = take.kind == L2_TRK_CLEAN ? L2_WALK_CLEAN : L2_WALK_FLUSH;
      if (!take.valid || !take.walk) continue;
      if (take.kind == L2_TRK_CLEAN || take.writeback) bank_cov.l2_walk_cg.sample(kind, L2_LINE_DIRTY);
      if (take.sharers != '0) bank_cov.l2_walk_cg.sample(kind, L2_LINE_SHARED);
    end
  endtask

  // Full park buffer, busy trackers and memory port outcomes
  task automatic sample_resources();
    bit full = park_buffer_full();
    bit busy = all_trackers_busy();
    if (full && !park_full_q) bank_cov.l2_resource_cg.sample(L2_RES_PARK_FULL);
    if (busy && !trackers_busy_q) bank_cov.l2_resource_cg.sample(L2_RES_TRACKERS_BUSY);
    if (full && busy && !(park_full_q && trackers_busy_q)) bank_cov.l2_resource_cg.sample(L2_RES_BOTH_FULL);
    if (wb_i.valid) bank_cov.l2_resource_cg.sample(L2_RES_WRITEBACK);
    if (wb_done_i.valid && wb_done_i.error) bank_cov.l2_resource_cg.sample(L2_RES_WRITEBACK_ERROR);
    if (fill_beat_i.valid && fill_beat_i.error) bank_cov.l2_resource_cg.sample(L2_RES_FILL_ERROR);
    park_full_q     = full;
    trackers_busy_q = busy;
  endtask

  // Requests of a port in its first reset cycle
  // Admitted means admitted in one of the cycles before the reset and not
  // yet past the decision. The data stages are the data-read stage and the
  // data-out stage, whose response the reset then drops.
  task automatic sample_port_resets();
    for (int p = 0; p < Ports; p++) begin
      bit admitted_now = new_valid_i && new_accept_i && new_req_i.port == PortW'(p);
      if (in_reset_i[p] && !in_reset_q[p]) begin
        if (admitted_q[p] != '0) reset_cov.l2_port_reset_cg.sample(L2_STATE_ADMITTED);
        if (parked_of(p)) reset_cov.l2_port_reset_cg.sample(L2_STATE_PARKED);
        if ((dreq_i.valid && dreq_i.respond && dreq_i.port == PortW'(p)) || (bout_i.valid && bout_i.port == PortW'(p)))
          reset_cov.l2_port_reset_cg.sample(L2_STATE_DATA);
      end
      admitted_q[p] = {admitted_q[p][ToDecide-2:0], admitted_now};
    end
    in_reset_q = in_reset_i;
  endtask

endmodule
