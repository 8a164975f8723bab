// ============================================================================
// sau_l2_track.sv
// L2 bank line trackers and park buffer
// ============================================================================
module sau_l2_track
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg  = L2FullCfg,
  parameter int unsigned Bank = 0,

  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned Trackers = Cfg.trackers,
  localparam int unsigned Entries  = Cfg.park_entries
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Tag pipeline
  output sau_l2_trk_view_t   [Trackers-1:0]              trk_view_o,
  output sau_l2_entry_view_t [ Entries-1:0]              entry_view_o,
  output logic               [ Entries-1:0][Entries-1:0] entry_older_o,
  output sau_l2_fill_offer_t                             fill_offer_o,
  output sau_l2_readmit_t                                readmit_o,
  output logic                                           wb_free_o,
  input  logic                                           fill_take_i,
  input  logic                                           readmit_take_i,
  input  sau_l2_decide_t                                 decide_i,
  input  sau_l2_hazard_t                                 hazard_i,
  input  sau_l2_hazard_t                                 hazard_next_i,

  // Data path
  input  logic [TrackerW-1:0] fill_tracker_i,
  output logic [   LineW-1:0] fill_data_o,

  // Memory port
  output sau_l2_fill_req_t  fill_req_o,
  input  logic              fill_req_ready_i,
  input  sau_l2_fill_beat_t fill_beat_i,
  input  sau_l2_wb_done_t   wb_done_i,

  // Invalidations
  output sau_l2_inv_t     [NumPorts-1:0] inv_o,
  input  logic            [NumPorts-1:0] inv_grant_i,
  input  sau_l2_inv_ack_t [NumPorts-1:0] inv_ack_i,

  output logic walk_busy_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NumCores      = Cfg.num_cores;
  localparam int unsigned WbBuffers     = Cfg.wb_buffers;
  localparam int unsigned BankBits      = l2_bank_bits(Cfg.num_banks);
  localparam int unsigned WbCountW      = $clog2(WbBuffers + 1);
  localparam int unsigned Beats         = BeatsPerLine;
  localparam logic [Beats-1:0] AllBeats = '1;

  if (NumCores > SharerW) begin : g_bad_cores
    $error("sau_l2_track: more cores than sharer bits");
  end

  // ==========================================================================
  // Tracker state
  // ==========================================================================
  logic             [Trackers-1:0]                            trk_valid_q;
  sau_l2_trk_kind_e [Trackers-1:0]                            trk_kind_q;
  logic             [Trackers-1:0]                            trk_walk_q;
  logic             [Trackers-1:0][LineAddrW-1:0]             trk_line_q;
  logic             [Trackers-1:0][   L2SetW-1:0]             trk_set_q;
  logic             [Trackers-1:0][   L2WayW-1:0]             trk_way_q;
  logic             [Trackers-1:0]                            trk_read_q;
  logic             [Trackers-1:0][    Beats-1:0]             trk_beats_q;
  logic             [Trackers-1:0]                            trk_error_q;
  logic             [Trackers-1:0]                            trk_admitted_q;
  logic             [Trackers-1:0]                            trk_fresh_q;
  logic             [Trackers-1:0][  SharerW-1:0]             trk_pending_q;
  logic             [Trackers-1:0][  SharerW-1:0]             trk_sent_q;
  logic             [Trackers-1:0]                            trk_wb_q;
  logic             [Trackers-1:0][ Trackers-1:0]             trk_older_q;
  logic             [Trackers-1:0][    Beats-1:0][ChunkW-1:0] gather_q;
  logic             [WbCountW-1:0]                            wb_free_q;
  logic                                                       wb_taken_q;
  logic             [         1:0]                            aged_valid_q;
  logic             [         1:0][ TrackerW-1:0]             aged_tracker_q;
  logic             [         1:0][   L2WayW-1:0]             aged_way_q;

  // ==========================================================================
  // Park buffer state
  // ==========================================================================
  logic             [ Entries-1:0]                            entry_valid_q;
  sau_l2_breq_t     [ Entries-1:0]                            entry_req_q;
  logic             [ Entries-1:0][LineAddrW-1:0]             entry_line_q;
  sau_l2_wait_e     [ Entries-1:0]                            entry_wait_q;
  logic             [ Entries-1:0][   EntryW-1:0]             entry_ahead_q;
  logic             [ Entries-1:0][ TrackerW-1:0]             entry_tracker_q;
  logic             [ Entries-1:0]                            entry_ready_q;
  logic             [ Entries-1:0]                            entry_flight_q;
  logic             [ Entries-1:0]                            entry_bus_error_q;
  logic             [ Entries-1:0][  Entries-1:0]             entry_older_q;

  // ==========================================================================
  // Views for the decision
  // ==========================================================================
  always_comb begin
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      trk_view_o[tracker].valid    = trk_valid_q[tracker];
      trk_view_o[tracker].excludes = trk_valid_q[tracker] && (trk_kind_q[tracker] != L2_TRK_EVICT);
      trk_view_o[tracker].line     = trk_line_q[tracker];
      trk_view_o[tracker].set      = trk_set_q[tracker];
      trk_view_o[tracker].way      = trk_way_q[tracker];
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      entry_view_o[entry].valid = entry_valid_q[entry];
      entry_view_o[entry].line  = entry_line_q[entry];
    end
  end

  assign entry_older_o = entry_older_q;

  // Write-back errors are logged by the memory port
  logic unused_wb_error;
  assign unused_wb_error = wb_done_i.error;
  assign wb_free_o       = wb_free_q > WbCountW'(wb_taken_q);
  assign walk_busy_o     = |(trk_valid_q & trk_walk_q);

  // ==========================================================================
  // Fill reads and gathering
  // ==========================================================================
  logic                hold_valid_q;
  logic [TrackerW-1:0] hold_tracker_q;
  logic [TrackerW-1:0] read_tracker;
  logic                read_any;
  logic                read_taken;

  // A read offered and not taken stays offered, so the request is stable
  always_comb begin
    read_any     = 1'b0;
    read_tracker = '0;
    for (int unsigned tracker = Trackers; tracker > 0; tracker--) begin
      if (trk_valid_q[tracker-1] && (trk_kind_q[tracker-1] == L2_TRK_FILL) &&
          trk_read_q[tracker-1]) begin
        read_any     = 1'b1;
        read_tracker = TrackerW'(tracker - 1);
      end
    end
    if (hold_valid_q) begin
      read_tracker = hold_tracker_q;
    end
  end

  always_comb begin
    fill_req_o         = '0;
    fill_req_o.valid   = read_any;
    fill_req_o.tracker = read_tracker;
    fill_req_o.line    = trk_line_q[read_tracker];
  end

  assign read_taken = fill_req_o.valid && fill_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q   <= 1'b0;
      hold_tracker_q <= '0;
    end else begin
      hold_valid_q   <= fill_req_o.valid && !fill_req_ready_i;
      hold_tracker_q <= read_tracker;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_beat_i.valid) begin
      gather_q[fill_beat_i.tracker][fill_beat_i.beat] <= fill_beat_i.data;
    end
  end

  assign fill_data_o = gather_q[fill_tracker_i];

  // Gathered fills, offered oldest tracker first
  logic [Trackers-1:0][Trackers-1:0] trk_older_than;
  logic [Trackers-1:0] gathered;
  logic [Trackers-1:0] fill_ready;
  logic [Trackers-1:0] fill_failed;

  always_comb begin
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      gathered[tracker]    = trk_valid_q[tracker] && (trk_kind_q[tracker] == L2_TRK_FILL) &&
                             (trk_beats_q[tracker] == AllBeats) && !trk_admitted_q[tracker];
      fill_ready[tracker] = gathered[tracker] && !trk_error_q[tracker];
      fill_failed[tracker] = gathered[tracker] && trk_error_q[tracker];
    end

    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      for (int unsigned other = 0; other < Trackers; other++) begin
        trk_older_than[tracker][other] = trk_older_q[other][tracker];
      end
    end

    fill_offer_o = '0;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (fill_ready[tracker] && !(|(fill_ready & trk_older_than[tracker]))) begin
        fill_offer_o.valid   = 1'b1;
        fill_offer_o.tracker = TrackerW'(tracker);
        fill_offer_o.line    = trk_line_q[tracker];
        fill_offer_o.way     = trk_way_q[tracker];
      end
    end
  end

  // ==========================================================================
  // Invalidation offers
  // ==========================================================================
  logic [NumPorts-1:0][TrackerW-1:0] offer_tracker;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      inv_o[port]         = '0;
      offer_tracker[port] = '0;
      if (port < NumCores) begin
        for (int unsigned tracker = Trackers; tracker > 0; tracker--) begin
          if (trk_valid_q[tracker-1] && !trk_fresh_q[tracker-1] &&
              trk_pending_q[tracker-1][port]) begin
            inv_o[port].valid   = 1'b1;
            offer_tracker[port] = TrackerW'(tracker - 1);
          end
        end
      end
      inv_o[port].tracker = offer_tracker[port];
      inv_o[port].line    = trk_line_q[offer_tracker[port]];
    end
  end

  // ==========================================================================
  // Tracker work and ends
  // ==========================================================================
  // Acknowledgments are counted in the cycle after they arrive. They come
  // late from the port inputs through the output queues, and the same
  // cycle's ends feed the readiness of every park entry.
  sau_l2_inv_ack_t [NumCores-1:0] ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumCores; port++) begin
        ack_q[port] <= inv_ack_i[port];
      end
    end
  end

  logic [Trackers-1:0][SharerW-1:0] pending_next;
  logic [Trackers-1:0][SharerW-1:0] sent_next;
  logic [Trackers-1:0][SharerW-1:0] acked;
  logic [Trackers-1:0]              wb_next;
  logic [Trackers-1:0]              trk_end;
  logic [Trackers-1:0]              work_done;
  logic                             any_end;

  always_comb begin
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      pending_next[tracker] = trk_pending_q[tracker];
      sent_next[tracker]    = trk_sent_q[tracker];
      acked[tracker]        = '0;
      for (int unsigned port = 0; port < NumCores; port++) begin
        acked[tracker][port] = ack_q[port].valid && (32'(ack_q[port].tracker) == tracker);
        if (inv_grant_i[port] && inv_o[port].valid && (32'(offer_tracker[port]) == tracker)) begin
          pending_next[tracker][port] = 1'b0;
          sent_next[tracker][port]    = 1'b1;
        end
        if (acked[tracker][port]) begin
          sent_next[tracker][port] = 1'b0;
        end
      end
      wb_next[tracker] = trk_wb_q[tracker] &&
                         !(wb_done_i.valid && (32'(wb_done_i.tracker) == tracker));

      // A fill ends at its decision or when its read fails, the other kinds
      // when their invalidations are gone and the write-back is answered.
      // A grant only moves a bit from pending to sent, so the end is taken
      // from both registers and the counted acknowledgments, which keeps the
      // grant, late from the port resets, off the end.
      if (trk_kind_q[tracker] == L2_TRK_FILL) begin
        trk_end[tracker] = trk_valid_q[tracker] &&
                           ((decide_i.fill_passed && (32'(decide_i.fill_tracker) == tracker)) ||
                            fill_failed[tracker]);
        work_done[tracker] = (fill_take_i && (32'(fill_offer_o.tracker) == tracker)) ||
                             fill_failed[tracker];
      end else begin
        trk_end[tracker] = trk_valid_q[tracker] &&
                           (((trk_pending_q[tracker] | trk_sent_q[tracker]) &
                             ~acked[tracker]) == '0) &&
                           !wb_next[tracker];
        work_done[tracker] = trk_end[tracker];
      end
    end
    any_end = |trk_end;
  end

  // Free trackers, found as the decision finds them
  logic                first_free_valid;
  logic                second_free_valid;
  logic [TrackerW-1:0] first_free;
  logic [TrackerW-1:0] second_free;

  always_comb begin
    sau_l2_free_pick_t pick;
    logic [MaxTrackers-1:0] free;

    free = '0;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      free[tracker] = !trk_valid_q[tracker];
    end
    pick = l2_free_pick(free);

    first_free_valid  = pick.first_valid;
    second_free_valid = pick.second_valid;
    first_free        = pick.first;
    second_free       = pick.second;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q    <= '0;
      trk_kind_q     <= '{default: L2_TRK_FILL};
      trk_walk_q     <= '0;
      trk_read_q     <= '0;
      trk_beats_q    <= '0;
      trk_error_q    <= '0;
      trk_admitted_q <= '0;
      trk_fresh_q    <= '0;
      trk_pending_q  <= '0;
      trk_sent_q     <= '0;
      trk_wb_q       <= '0;
      trk_older_q    <= '0;
    end else begin
      for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
        trk_pending_q[tracker] <= pending_next[tracker];
        trk_sent_q[tracker]    <= sent_next[tracker];
        trk_wb_q[tracker]      <= wb_next[tracker];
        trk_fresh_q[tracker]   <= 1'b0;
        if (trk_end[tracker]) begin
          trk_valid_q[tracker] <= 1'b0;
          trk_walk_q[tracker]  <= 1'b0;
        end
        if (read_taken && (32'(read_tracker) == tracker)) begin
          trk_read_q[tracker] <= 1'b0;
        end
        if (fill_beat_i.valid && (32'(fill_beat_i.tracker) == tracker)) begin
          trk_beats_q[tracker][fill_beat_i.beat] <= 1'b1;
          if (fill_beat_i.error) begin
            trk_error_q[tracker] <= 1'b1;
          end
        end
        if (fill_take_i && (32'(fill_offer_o.tracker) == tracker)) begin
          trk_admitted_q[tracker] <= 1'b1;
        end
      end

      // Trackers taken by the decision, which takes only the first two free
      // ones. Indexing by them keeps the take's tracker field off the enables.
      if (decide_i.take[0].valid) begin
        trk_valid_q[first_free] <= 1'b1;
      end
      if (decide_i.take[1].valid) begin
        trk_valid_q[second_free] <= 1'b1;
      end

      // The other fields of a take are loaded into the first two free
      // trackers every cycle, like the allocation fields below
      if (first_free_valid) begin
        trk_kind_q[first_free]     <= decide_i.take[0].kind;
        trk_read_q[first_free]     <= decide_i.take[0].kind == L2_TRK_FILL;
        trk_walk_q[first_free]     <= decide_i.take[0].walk;
        trk_beats_q[first_free]    <= '0;
        trk_error_q[first_free]    <= 1'b0;
        trk_admitted_q[first_free] <= 1'b0;
        trk_fresh_q[first_free]    <= 1'b1;
        trk_pending_q[first_free]  <= decide_i.take[0].sharers;
        trk_sent_q[first_free]     <= '0;
        trk_wb_q[first_free]       <= decide_i.take[0].writeback;
      end
      if (second_free_valid) begin
        trk_kind_q[second_free]     <= decide_i.take[1].kind;
        trk_read_q[second_free]     <= decide_i.take[1].kind == L2_TRK_FILL;
        trk_walk_q[second_free]     <= decide_i.take[1].walk;
        trk_beats_q[second_free]    <= '0;
        trk_error_q[second_free]    <= 1'b0;
        trk_admitted_q[second_free] <= 1'b0;
        trk_fresh_q[second_free]    <= 1'b1;
        trk_pending_q[second_free]  <= decide_i.take[1].sharers;
        trk_sent_q[second_free]     <= '0;
        trk_wb_q[second_free]       <= decide_i.take[1].writeback;
      end

      // Ages of the trackers taken in the cycle before. A fill cannot be
      // gathered that soon, so the late update is never seen, and it keeps
      // the age matrix off the decision's path. A tracker that ends in this
      // cycle may still be marked older. Its bit is never read while it is
      // free or in the cycle after its next take, and the age update of that
      // take clears it.
      for (int unsigned take = 0; take < 2; take++) begin
        if (aged_valid_q[take]) begin
          for (int unsigned other = 0; other < Trackers; other++) begin
            trk_older_q[other][aged_tracker_q[take]] <= trk_valid_q[other];
            trk_older_q[aged_tracker_q[take]][other] <= 1'b0;
          end
        end
      end
    end
  end

  // The first two free trackers load the fields of both takes every cycle,
  // taken or not, to keep the late outcome off this wide enable. A free
  // tracker's fields are never read, and the decision only takes these two.
  always_ff @(posedge clk_i) begin
    if (first_free_valid) begin
      trk_line_q[first_free] <= decide_i.take[0].line;
      trk_set_q[first_free]  <= decide_i.take[0].set;
    end
    if (second_free_valid) begin
      trk_line_q[second_free] <= decide_i.take[1].line;
      trk_set_q[second_free]  <= decide_i.take[1].set;
    end
  end

  // The way comes last out of the victim choice, so it is written a cycle
  // after the take. Nothing reads it in that cycle: the decision masks the
  // trackers taken the cycle before and takes their way from its own
  // register, and a fill is not gathered that soon.
  always_ff @(posedge clk_i) begin
    for (int unsigned take = 0; take < 2; take++) begin
      if (aged_valid_q[take]) begin
        trk_way_q[aged_tracker_q[take]] <= aged_way_q[take];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_valid_q   <= '0;
      aged_tracker_q <= '0;
    end else begin
      for (int unsigned take = 0; take < 2; take++) begin
        aged_valid_q[take]   <= decide_i.take[take].valid;
        aged_tracker_q[take] <= decide_i.take[take].tracker;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned take = 0; take < 2; take++) begin
      aged_way_q[take] <= decide_i.take[take].way;
    end
  end

  // Write-back buffers. The count takes a decision's buffer a cycle late,
  // from a register, and the free flag subtracts that register meanwhile.
  // The late takes thus reach one flop and no adder.
  logic [1:0] wb_taken;

  assign wb_taken[0] = decide_i.take[0].valid && decide_i.take[0].writeback;
  assign wb_taken[1] = decide_i.take[1].valid && decide_i.take[1].writeback;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_free_q  <= WbCountW'(WbBuffers);
      wb_taken_q <= 1'b0;
    end else begin
      wb_free_q  <= wb_free_q + WbCountW'(wb_done_i.valid) - WbCountW'(wb_taken_q);
      wb_taken_q <= |wb_taken;
    end
  end

  // ==========================================================================
  // Park entries
  // ==========================================================================
  logic [Entries-1:0][Entries-1:0] entry_older_than;
  logic [Entries-1:0]              eligible;
  logic [Entries-1:0]              held;
  logic [Entries-1:0]              held_q;
  logic [Entries-1:0]              line_failed;
  logic [Trackers-1:0]             trk_done;
  logic                            park_failed;
  logic [ EntryW-1:0]              park_entry;
  logic [Entries-1:0]              entry_fresh_q;
  logic                            ended_q;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      eligible[entry]    = entry_valid_q[entry] && !entry_flight_q[entry] && entry_ready_q[entry];
      line_failed[entry] = 1'b0;
      for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
        if (fill_failed[tracker] && (trk_line_q[tracker] == entry_line_q[entry])) begin
          line_failed[entry] = 1'b1;
        end
      end
    end

    for (int unsigned entry = 0; entry < Entries; entry++) begin
      for (int unsigned other = 0; other < Entries; other++) begin
        entry_older_than[entry][other] = entry_older_q[other][entry];
      end
    end

    // The oldest ready entry is withheld, and no younger one offered, while
    // the compare stage holds a possible writer of its macro pair at another
    // line. The hold is registered from the tag-read stage's hazard, which is
    // the compare stage's in the next cycle. An entry parked at that edge
    // has a stale hold, but it is not ready before the cycle after.
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      held[entry] = hazard_next_i.valid && (entry_req_q[entry].status == L2_ST_OK) &&
                    !entry_bus_error_q[entry] && !line_failed[entry] &&
                    (entry_req_q[entry].addr[LineOffW+BankBits] == hazard_next_i.pair) &&
                    (entry_line_q[entry] != hazard_next_i.line);
    end

    readmit_o = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (eligible[entry] && !(|(eligible & entry_older_than[entry]))) begin
        readmit_o.valid     = !held_q[entry];
        readmit_o.entry     = EntryW'(entry);
        readmit_o.bus_error = entry_bus_error_q[entry];
        readmit_o.req       = entry_req_q[entry];
      end
    end
  end

  // Trackers whose work is done as their registers show it: ended, or a
  // fill already admitted. A tracker taken at the last edge shows neither.
  always_comb begin
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      trk_done[tracker] = !trk_valid_q[tracker] ||
                          ((trk_kind_q[tracker] == L2_TRK_FILL) && trk_admitted_q[tracker]);
    end
  end

  always_comb begin
    park_entry  = decide_i.park.entry;
    park_failed = 1'b0;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (fill_failed[tracker] &&
          (trk_line_q[tracker] == decide_i.park.req.addr[L2AddrW-1:LineOffW])) begin
        park_failed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      ended_q <= 1'b0;
    end else begin
      held_q  <= held;
      ended_q <= any_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q     <= '0;
      entry_wait_q      <= '{default: L2_WAIT_FREE};
      entry_ahead_q     <= '0;
      entry_tracker_q   <= '0;
      entry_ready_q     <= '0;
      entry_flight_q    <= '0;
      entry_bus_error_q <= '0;
      entry_older_q     <= '0;
      entry_fresh_q     <= '0;
    end else begin
      entry_fresh_q <= '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (entry_wait_q[entry] == L2_WAIT_TRACKER && work_done[entry_tracker_q[entry]]) begin
          entry_ready_q[entry] <= 1'b1;
        end
        if (entry_wait_q[entry] == L2_WAIT_FREE && any_end) begin
          entry_ready_q[entry] <= 1'b1;
        end

        // An entry parked at the last edge catches up on the events of its
        // decision's cycle, which its park did not wait for. Its readiness is
        // a cycle late, so the late outcome of the decision reaches only the
        // write enables of the park.
        if (entry_fresh_q[entry] && (entry_wait_q[entry] == L2_WAIT_TRACKER) &&
            trk_done[entry_tracker_q[entry]]) begin
          entry_ready_q[entry] <= 1'b1;
        end
        if (entry_fresh_q[entry] && (entry_wait_q[entry] == L2_WAIT_FREE) && ended_q) begin
          entry_ready_q[entry] <= 1'b1;
        end

        // A chained entry is ready once the entry ahead of it has left
        if ((entry_wait_q[entry] == L2_WAIT_ENTRY) && decide_i.park.leave &&
            (decide_i.park.entry == entry_ahead_q[entry])) begin
          entry_ready_q[entry] <= 1'b1;
        end
        if (line_failed[entry]) begin
          entry_bus_error_q[entry] <= 1'b1;
        end
      end

      if (readmit_take_i) begin
        entry_flight_q[readmit_o.entry] <= 1'b1;
        entry_ready_q[readmit_o.entry]  <= 1'b0;
      end

      if (decide_i.park.leave) begin
        entry_valid_q[decide_i.park.entry]  <= 1'b0;
        entry_flight_q[decide_i.park.entry] <= 1'b0;
      end

      if (decide_i.park.park) begin
        entry_valid_q[park_entry]   <= 1'b1;
        entry_wait_q[park_entry]    <= decide_i.park.wait_kind;
        entry_ahead_q[park_entry]   <= decide_i.park.wait_entry;
        entry_tracker_q[park_entry] <= decide_i.park.wait_tracker;
        entry_ready_q[park_entry]   <= 1'b0;
        entry_flight_q[park_entry]  <= 1'b0;
        entry_fresh_q[park_entry]   <= 1'b1;
        if (!decide_i.park.readmitted) begin
          entry_bus_error_q[park_entry] <= park_failed;
          for (int unsigned other = 0; other < Entries; other++) begin
            entry_older_q[other][park_entry] <= entry_valid_q[other];
            entry_older_q[park_entry][other] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide_i.park.park && !decide_i.park.readmitted) begin
      entry_req_q[decide_i.park.entry]  <= decide_i.park.req;
      entry_line_q[decide_i.park.entry] <= decide_i.park.req.addr[L2AddrW-1:LineOffW];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_park_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decide_i.park.park && !decide_i.park.readmitted |-> !entry_valid_q[decide_i.park.entry])
  else $error("bank %0d: park buffer overflow into entry %0d", Bank, decide_i.park.entry);

  a_repark_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (decide_i.park.park && decide_i.park.readmitted) || decide_i.park.leave |->
      entry_valid_q[decide_i.park.entry] && entry_flight_q[decide_i.park.entry])
  else
    $error(
        "bank %0d: entry %0d left or parked again while not in flight", Bank, decide_i.park.entry
    );

  a_readmit_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) readmit_take_i |-> readmit_o.valid)
  else $error("bank %0d: re-admission of no entry", Bank);

  a_fill_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_take_i |-> fill_offer_o.valid)
  else $error("bank %0d: fill admitted without an offer", Bank);

  for (genvar tracker = 0; tracker < Trackers; tracker++) begin : g_tracker_check
    for (genvar other = tracker + 1; other < Trackers; other++) begin : g_pair
      a_one_tracker_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        trk_valid_q[tracker] && trk_valid_q[other] |-> trk_line_q[tracker] != trk_line_q[other])
      else
        $error(
            "bank %0d: trackers %0d and %0d on line %0h", Bank, tracker, other, trk_line_q[tracker]
        );
    end
  end

  for (genvar take = 0; take < 2; take++) begin : g_take_check
    a_take_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i.take[take].valid |-> !trk_valid_q[decide_i.take[take].tracker])
    else $error("bank %0d: tracker %0d taken while busy", Bank, decide_i.take[take].tracker);
  end

  a_take_first_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decide_i.take[0].valid |-> first_free_valid && (decide_i.take[0].tracker == first_free))
  else $error("bank %0d: first take of tracker %0d not the first free", Bank,
              decide_i.take[0].tracker);

  a_take_second_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decide_i.take[1].valid |-> second_free_valid && (decide_i.take[1].tracker == second_free))
  else $error("bank %0d: second take of tracker %0d not the second free", Bank,
              decide_i.take[1].tracker);

  a_beat_for_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_beat_i.valid |-> trk_valid_q[fill_beat_i.tracker] &&
                          (trk_kind_q[fill_beat_i.tracker] == L2_TRK_FILL) &&
                          !trk_read_q[fill_beat_i.tracker] &&
                          !trk_beats_q[fill_beat_i.tracker][fill_beat_i.beat])
  else
    $error("bank %0d: read beat for tracker %0d that has no read open", Bank, fill_beat_i.tracker);

  a_wb_done_for_tracker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_done_i.valid |-> trk_valid_q[wb_done_i.tracker] && trk_wb_q[wb_done_i.tracker])
  else
    $error("bank %0d: write-back answer for tracker %0d without one open", Bank, wb_done_i.tracker);

  a_wb_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(wb_free_q) <= WbBuffers) && (wb_free_q >= WbCountW'(wb_taken_q)))
  else $error("bank %0d: write-back buffer count %0d out of range", Bank, wb_free_q);

  a_one_wb_per_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wb_taken))
  else $error("bank %0d: two write-back buffers taken by one decision", Bank);

  a_wb_taken_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (decide_i.take[0].valid && decide_i.take[0].writeback) ||
    (decide_i.take[1].valid && decide_i.take[1].writeback) |-> wb_free_o)
  else $error("bank %0d: write-back buffer taken while none is free", Bank);

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_check
    a_grant_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) inv_grant_i[port] |-> inv_o[port].valid)
    else $error("bank %0d: invalidation grant to port %0d without an offer", Bank, port);

    if (port < NumCores) begin : g_core
      a_ack_sent :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        inv_ack_i[port].valid |-> trk_valid_q[inv_ack_i[port].tracker] &&
                                  (trk_sent_q[inv_ack_i[port].tracker][port] ||
                                   (inv_grant_i[port] &&
                                    (offer_tracker[port] == inv_ack_i[port].tracker))))
      else $error("bank %0d: invalidation of port %0d acknowledged that was not sent", Bank, port);

      a_ack_counted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ack_q[port].valid |-> trk_valid_q[ack_q[port].tracker] &&
                              trk_sent_q[ack_q[port].tracker][port] &&
                              !trk_pending_q[ack_q[port].tracker][port])
      else $error("bank %0d: invalidation of port %0d counted that was not sent", Bank, port);
    end else begin : g_accelerator
      a_no_ack :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !inv_ack_i[port].valid)
      else $error("bank %0d: invalidation acknowledged by accelerator port %0d", Bank, port);
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry_check
    a_hold_current :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      eligible[entry] |-> held_q[entry] == (hazard_i.valid &&
                                            (entry_req_q[entry].status == L2_ST_OK) &&
                                            !entry_bus_error_q[entry] &&
                                            (entry_req_q[entry].addr[LineOffW+BankBits] ==
                                             hazard_i.pair) &&
                                            (entry_line_q[entry] != hazard_i.line)))
    else $error("bank %0d: registered hold of entry %0d differs from the hazard", Bank, entry);

    a_fresh_not_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_fresh_q[entry] |-> entry_valid_q[entry] && !entry_ready_q[entry])
    else $error("bank %0d: entry %0d ready in the cycle after its park", Bank, entry);
  end

  a_fill_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_req_o.valid && !fill_req_ready_i |=> fill_req_o.valid &&
                                             (fill_req_o.tracker == $past(
      fill_req_o.tracker
  )))
  else $error("bank %0d: fill read withdrawn before it was taken", Bank);

  a_gather_after_data_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_beat_i.valid |-> !(decide_i.fill_passed && (decide_i.fill_tracker == fill_beat_i.tracker)))
  else
    $error(
        "bank %0d: gather buffer of tracker %0d written under its fill", Bank, fill_beat_i.tracker
    );
`endif

endmodule
