// ============================================================================
// dispatch_props.sv
// Job properties of one dispatcher launch unit
// ============================================================================
module sau_dispatch_props
  import sau_dispatch_pkg::*;
#(
    parameter sau_dispatch_cfg_t Cfg      = DispatchFormalCfg,
    parameter int unsigned       AccIndex = 0,

    localparam int unsigned Jobs   = Cfg.jobs_per_acc,
    localparam int unsigned NumSrc = Cfg.num_src,
    localparam int unsigned IndexW = (Jobs > 1) ? $clog2(Jobs) : 1,
    localparam int unsigned LevelW = SlotW + 1,
    localparam int unsigned JobW   = KeyW + SlotW + SrcW + 1 + WaitW
) (
    input logic clk_i,
    input logic rst_ni,

    // Only some fields of the unit's transfers are checked.
    /* verilator lint_off UNUSEDSIGNAL */

    // Launch unit ports
    input logic                [  KeyW-1:0] time_key_i,
    input logic                             fault_i,
    input logic                [NumSrc-1:0] src_reset_i,
    input logic                             acc_reset_i,
    input logic                [LimitW-1:0] grace_i,
    input sau_dispatch_probe_t              probe_i,
    input sau_dispatch_exec_t               exec_i,
    input logic                [  GenW-1:0] slot_gen_i       [Jobs],
    input logic                             exec_removed_i,
    input logic                [  Jobs-1:0] free_i,
    input logic                             acc_start_valid_i,
    input logic                             acc_start_ready_i,

    // Launch unit internals
    input sau_dispatch_start_t              offer_i,
    input logic                             start_i,
    input logic                             load_i,
    input logic                [ SlotW-1:0] load_slot_i,
    input logic                             drop_i,
    input logic                [ SlotW-1:0] drop_slot_i,
    input logic                [  Jobs-1:0] fault_end_i,
    input logic                             done_end_i,
    input logic                [IndexW-1:0] done_index_i,
    input logic                [  Jobs-1:0] running_i,
    input logic                [IndexW-1:0] read_index_i[2],
    input logic                [  GenW-1:0] read_gen_i  [2],

    // Queue internals
    input logic [  JobW-1:0] job_i    [Jobs],
    input logic [  Jobs-1:0] valid_i,
    input logic [  Jobs-1:0] due_i,
    input logic [  Jobs-1:0] killed_i,
    input logic [  Jobs-1:0] behind_i,
    input logic [  Jobs-1:0] named_i,
    input logic              offered_i,
    input logic [LevelW-1:0] level_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Types and helpers
  // ==========================================================================
  // Layout of a queue entry's job fields
  typedef struct packed {
    logic [KeyW-1:0]  key;
    logic [SlotW-1:0] slot;
    logic [SrcW-1:0]  source;
    logic             drop_late;
    logic [WaitW-1:0] waited;
  } job_t;

  localparam int unsigned SrcSpan = 1 << SrcW;
  localparam int unsigned CountW = $clog2(Jobs + 1);

  localparam logic [WaitW-1:0] WaitMax = '1;
  localparam logic [WaitW-1:0] FirstWait = WaitW'(2);
  localparam logic [AccW-1:0] AccId = AccW'(AccIndex);

  typedef logic [IndexW-1:0] index_t;

  function automatic logic in_range(logic [SlotW-1:0] slot);
    return 32'(slot) < Jobs;
  endfunction

  function automatic logic [Jobs-1:0] onehot(logic valid, logic [SlotW-1:0] slot);
    logic [Jobs-1:0] result;
    for (int unsigned s = 0; s < Jobs; s++) begin
      result[s] = valid && (slot == SlotW'(s));
    end
    return result;
  endfunction

  function automatic logic source_in_reset(logic [NumSrc-1:0] resets, logic [SrcW-1:0] source);
    logic [SrcSpan-1:0] wide;
    wide             = '0;
    wide[NumSrc-1:0] = resets;
    return wide[source];
  endfunction

  job_t job[Jobs];

  for (genvar i = 0; i < Jobs; i++) begin : g_job
    assign job[i] = job_t'(job_i[i]);
  end

  // ==========================================================================
  // Observed events
  // ==========================================================================
  logic            insert;
  logic            cancel;
  logic [Jobs-1:0] fresh;
  logic [Jobs-1:0] started;
  logic [Jobs-1:0] loaded;
  logic [Jobs-1:0] end_done;
  logic [Jobs-1:0] end_drop;
  logic [Jobs-1:0] end_reset;
  logic [Jobs-1:0] end_fault;
  logic [Jobs-1:0] end_kill;
  logic [Jobs-1:0] end_cancel;
  logic [Jobs-1:0] ended;
  logic [Jobs-1:0] ended_twice;

  assign insert     = exec_i.valid && !exec_i.cancel;
  assign cancel     = exec_i.valid && exec_i.cancel;
  assign fresh      = onehot(insert, exec_i.slot);
  assign started    = onehot(start_i, offer_i.handle.slot);
  assign loaded     = onehot(load_i, load_slot_i);
  assign end_done   = onehot(done_end_i, SlotW'(done_index_i));
  assign end_drop   = onehot(drop_i, drop_slot_i);
  assign end_reset  = {Jobs{acc_reset_i}} & running_i;
  assign end_fault  = fault_end_i;
  assign end_kill   = free_i;
  assign end_cancel = onehot(exec_removed_i, exec_i.slot);
  assign ended      = end_done | end_drop | end_reset | end_fault | end_kill | end_cancel;

  always_comb begin
    for (int unsigned s = 0; s < Jobs; s++) begin
      logic [5:0] kinds;
      kinds = {end_done[s], end_drop[s], end_reset[s], end_fault[s], end_kill[s], end_cancel[s]};
      ended_twice[s] = (kinds & (kinds - 6'd1)) != '0;
    end
  end

  // ==========================================================================
  // Ghost jobs
  // ==========================================================================
  // One record per job slot of this accelerator, filled at insertion and
  // moved by the events seen at the unit. Order bit [r][s] is set when job r
  // goes ahead of job s.
  logic [ Jobs-1:0]           queued_q;
  logic [ Jobs-1:0]           running_q;
  logic [ Jobs-1:0]           due_q;
  logic [ Jobs-1:0]           killed_q;
  logic [ Jobs-1:0]           behind_q;
  logic [ Jobs-1:0]           named_q;
  logic [ Jobs-1:0]           late_q;
  logic [ Jobs-1:0][Jobs-1:0] order_q;
  logic [ KeyW-1:0]           key_q        [Jobs];
  logic [ SrcW-1:0]           source_q     [Jobs];
  logic [ GenW-1:0]           gen_q        [Jobs];
  logic [WaitW-1:0]           wait_q       [Jobs];
  logic                       offer_q;
  logic [SlotW-1:0]           offer_slot_q;
  logic [ KeyW-1:0]           time_key_q;

  logic [ Jobs-1:0]           live;
  logic [ Jobs-1:0]           passed;
  logic [ Jobs-1:0]           due_now;
  logic [ Jobs-1:0]           src_reset;
  logic [ Jobs-1:0]           offer_kept;
  logic [ Jobs-1:0]           queued_d;
  logic [ Jobs-1:0][Jobs-1:0] ahead_of;
  logic                       fresh_passed;

  assign live         = queued_q | running_q;
  assign fresh_passed = key_at_or_before(exec_i.key, time_key_i);

  for (genvar s = 0; s < Jobs; s++) begin : g_slot_state
    assign passed[s]     = key_at_or_before(key_q[s], time_key_i);
    assign due_now[s]    = due_q[s] || passed[s];
    assign src_reset[s]  = source_in_reset(src_reset_i, source_q[s]);
    assign offer_kept[s] = offer_q && (offer_slot_q == SlotW'(s)) && !start_i && !acc_reset_i;

    for (genvar r = 0; r < Jobs; r++) begin : g_ahead
      assign ahead_of[s][r] = order_q[r][s];
    end
  end

  assign queued_d = (queued_q | fresh) & ~ended & ~started;

  // Insertion marks of a submit probe
  logic            probe_submit;
  logic            fresh_marked;
  logic [Jobs-1:0] marked;

  assign probe_submit = probe_i.valid && !probe_i.cancel;
  assign fresh_marked = probe_submit && (fresh_passed || key_at_or_before(exec_i.key, probe_i.key));

  for (genvar s = 0; s < Jobs; s++) begin : g_marked
    assign marked[s] = probe_submit && (due_now[s] || key_at_or_before(key_q[s], probe_i.key));
  end

  // ==========================================================================
  // Queue front and offer candidate
  // ==========================================================================
  // The front job has no queued job ahead of it and the second has one.
  // The candidate is the front job, or the one behind it when the front
  // leaves.
  logic [ Jobs-1:0] first;
  logic [ Jobs-1:0] second;
  logic [ Jobs-1:0] past_grace;
  logic [ Jobs-1:0] drop_ready;
  logic [WaitW-1:0] grace_limit;

  assign grace_limit = WaitW'(grace_i) + WaitW'(2);

  for (genvar s = 0; s < Jobs; s++) begin : g_front
    logic [Jobs-1:0] in_front;

    assign in_front = queued_q & ahead_of[s] & ~onehot(1'b1, SlotW'(s));
    assign first[s] = queued_q[s] && (in_front == '0);
    assign second[s] = queued_q[s] && (in_front != '0) && ((in_front & (in_front - 1'b1)) == '0);
    assign past_grace[s] = due_q[s] && (wait_q[s] >= grace_limit) && late_q[s];
    assign drop_ready[s] = !offer_q && !killed_q[s] && past_grace[s];
  end

  logic            front_starts;
  logic            front_drops;
  logic            front_killed;
  logic            front_leaves;
  logic [Jobs-1:0] candidate;
  logic            offer_free;
  logic            eligible;
  logic [Jobs-1:0] cand_ok;

  assign front_starts = start_i;
  assign front_drops  = |(first & drop_ready) && !fault_i;
  assign front_killed = |(first & killed_q);
  assign front_leaves = front_starts || front_drops || front_killed;
  assign candidate    = front_leaves ? second : first;
  assign offer_free   = !offer_q || start_i;
  assign cand_ok      = candidate & due_now & ~killed_q & ~src_reset & ~past_grace;
  assign eligible     = offer_free && !fault_i && !acc_reset_i && (cand_ok != '0);

  // ==========================================================================
  // Ghost update
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q     <= '0;
      running_q    <= '0;
      due_q        <= '0;
      killed_q     <= '0;
      behind_q     <= '0;
      named_q      <= '0;
      late_q       <= '0;
      order_q      <= '0;
      offer_q      <= 1'b0;
      offer_slot_q <= '0;
      time_key_q   <= '0;
    end else begin
      queued_q   <= queued_d;
      running_q  <= (running_q | started) & ~end_done & ~end_reset;
      time_key_q <= time_key_i;

      // Offer register
      if (load_i) begin
        offer_q      <= 1'b1;
        offer_slot_q <= load_slot_i;
      end else if (start_i || acc_reset_i) begin
        offer_q <= 1'b0;
      end

      for (int unsigned s = 0; s < Jobs; s++) begin
        // Due mark, kill mark and insertion marks of the next probe
        if (fresh[s]) begin
          due_q[s] <= fresh_passed;
          killed_q[s] <= source_in_reset(src_reset_i, exec_i.source);
          late_q[s] <= exec_i.drop_late;
          behind_q[s] <= fresh_marked;
        end else begin
          due_q[s] <= queued_d[s] && due_now[s];
          killed_q[s] <= queued_d[s] && (killed_q[s] || (src_reset[s] && !offer_kept[s]));
          behind_q[s] <= queued_d[s] && marked[s];
        end
        named_q[s] <= queued_d[s] && probe_i.valid && probe_i.cancel && (probe_i.slot == SlotW'(s));

        // A new job goes behind every job marked by its probe and behind the
        // job that loads the offer in its insertion cycle.
        if (insert && (exec_i.slot == SlotW'(s))) begin
          for (int unsigned r = 0; r < Jobs; r++) begin
            order_q[r][s] <= queued_q[r] && (behind_q[r] || loaded[r]);
            order_q[s][r] <= queued_q[r] && !(behind_q[r] || loaded[r]);
          end
        end
      end
    end
  end

  // Job fields, read only while the job is queued or running
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Jobs; s++) begin
      if (fresh[s]) begin
        key_q[s]    <= exec_i.key;
        source_q[s] <= exec_i.source;
        gen_q[s]    <= slot_gen_i[s];
        wait_q[s]   <= fresh_passed ? FirstWait : '0;
      end else if (due_q[s]) begin
        wait_q[s] <= (wait_q[s] == WaitMax) ? wait_q[s] : wait_q[s] + 1'b1;
      end else begin
        wait_q[s] <= passed[s] ? FirstWait : '0;
      end
    end
  end

  // ==========================================================================
  // Registered conditions
  // ==========================================================================
  // The proof form reads these where the simulation form uses |=>.
  logic                           fault_q;
  logic                           kept_q;
  logic                           eligible_q;
  logic                [Jobs-1:0] cand_q;
  sau_dispatch_probe_t            probe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q    <= 1'b0;
      kept_q     <= 1'b0;
      eligible_q <= 1'b0;
      cand_q     <= '0;
      probe_q    <= '0;
    end else begin
      fault_q    <= fault_i;
      kept_q     <= offered_i && !start_i && !acc_reset_i;
      eligible_q <= eligible;
      cand_q     <= cand_ok;
      probe_q    <= probe_i;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic [Jobs-1:0] offer_onehot;
  logic [Jobs-1:0] offer_due;
  logic [Jobs-1:0] order_clear;
  logic [Jobs-1:0] end_kind;

  assign offer_onehot = onehot(1'b1, offer_i.handle.slot);

  for (genvar s = 0; s < Jobs; s++) begin : g_props
    assign offer_due[s]   = !offer_onehot[s] || (queued_q[s] && due_q[s]
                                                 && (offer_i.handle.gen == gen_q[s]));
    assign order_clear[s] = !loaded[s] || ((queued_q & queued_d & ~loaded & ahead_of[s]) == '0);
    // Each end fits the state of its job
    assign end_kind[s]    = !ended_twice[s]
        && (!(end_done[s] || end_reset[s]) || running_q[s])
        && (!(end_drop[s] || end_cancel[s]) || queued_q[s])
        && (!(end_fault[s] || end_kill[s]) || queued_q[s] || fresh[s]);
  end

  // Every accepted job ends exactly once
  logic ends_fresh;
  logic ends_once;
  logic ends_drop;

  assign ends_fresh = !insert || (in_range(exec_i.slot) && !(|(live & fresh)));
  assign ends_once  = &end_kind;
  assign ends_drop  = drop_i == front_drops && (!drop_i || |(first & end_drop));

  // A job that has not ended is still queued or running
  logic [Jobs-1:0] present;
  logic [CountW-1:0] queued_count;
  logic ends_kept;

  for (genvar s = 0; s < Jobs; s++) begin : g_present
    always_comb begin
      present[s] = 1'b0;
      for (int unsigned i = 0; i < Jobs; i++) begin
        if (valid_i[i] && (job[i].slot == SlotW'(s))) begin
          present[s] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    queued_count = '0;
    for (int unsigned s = 0; s < Jobs; s++) begin
      queued_count = queued_count + CountW'(queued_q[s]);
    end
  end

  assign ends_kept = (present == queued_q) && (32'(queued_count) == 32'(level_i))
      && (running_i == running_q);

  // Offers
  logic offers_load;
  logic offers_due;
  logic offers_fault;
  logic offers_reset;

  assign offers_load = !load_i || (!fault_i && in_range(
      load_slot_i
  ) && |(loaded & queued_q & due_now));
  assign offers_due = !acc_start_valid_i || ((offer_i.handle.acc == AccId) && (&offer_due));
  assign offers_fault = !fault_q || kept_q || !acc_start_valid_i;
  assign offers_reset = !acc_reset_i || !acc_start_valid_i;

  // Key-then-acceptance order
  logic order_offer;

  assign order_offer = &order_clear;

  // Cancel
  logic [Jobs-1:0] cancel_hit;
  logic            cancel_removes;

  assign cancel_hit = onehot(cancel, exec_i.slot);
  assign cancel_removes = exec_removed_i == (!fault_i
      && |(cancel_hit & queued_q & ~killed_q & ~loaded & ~(first & drop_ready))
      && !(offer_q && (offer_slot_q == exec_i.slot)));

  // Start
  logic start_load;
  logic start_offer;

  assign start_load = (load_i == eligible) && (!load_i || (loaded == cand_ok));
  assign start_offer = !eligible_q || acc_reset_i || (acc_start_valid_i && ((onehot(
      1'b1, offer_i.handle.slot
  ) & cand_q) != '0));

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // These tie the queue, the offer and the running jobs to the ghost, so
  // that the properties are inductive.
  logic [Jobs-1:0] inv_entry;
  logic [Jobs-1:0] inv_future;
  logic [Jobs-1:0] inv_pair;

  for (genvar i = 0; i < Jobs; i++) begin : g_entry_inv
    index_t index;

    assign index = index_t'(job[i].slot);

    assign inv_entry[i] = valid_i[i] == (32'(level_i) > i) && (valid_i[i] ? (in_range(
        job[i].slot
    ) && queued_q[index] && (job[i].key == key_q[index]) && (job[i].source == source_q[index]) &&
        (job[i].drop_late == late_q[index]) && (job[i].waited == wait_q[index]) &&
        (due_i[i] == due_q[index]) && (killed_i[i] == killed_q[index]) &&
        (behind_i[i] == behind_q[index]) && (named_i[i] == named_q[index])) :
        !(due_i[i] || killed_i[i] || behind_i[i] || named_i[i]));

    always_comb begin
      inv_pair[i] = 1'b1;
      for (int unsigned j = i + 1; j < Jobs; j++) begin
        if (valid_i[j]) begin
          if (!order_q[index][index_t'(job[j].slot)] || order_q[index_t'(job[j].slot)][index]) begin
            inv_pair[i] = 1'b0;
          end
          if (due_i[j] && !due_i[i]) begin
            inv_pair[i] = 1'b0;
          end
          if (!due_i[i] && !due_i[j] && !key_at_or_before(job[i].key, job[j].key)) begin
            inv_pair[i] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar s = 0; s < Jobs; s++) begin : g_slot_inv
    // A job not yet due lies ahead of the time seen in the last cycle, and
    // a job is queued or running, never both.
    assign inv_future[s] = !(queued_q[s] && running_q[s])
        && (!queued_q[s] || due_q[s] || !key_at_or_before(
        key_q[s], time_key_q
    )) && (!queued_q[s] || due_q[s] || (wait_q[s] == '0)) &&
        (!queued_q[s] || !due_q[s] || (wait_q[s] >= FirstWait)) &&
        (!live[s] || (gen_q[s] == slot_gen_i[s]));
  end

  // Marks of the last probe, and the request that executes after it. An
  // insertion passed its lead check against the time of its probe cycle.
  logic [Jobs-1:0] inv_marks;
  logic [KeyW-1:0] exec_lead;
  logic            inv_exec;

  for (genvar s = 0; s < Jobs; s++) begin : g_mark_inv
    assign inv_marks[s] = !queued_q[s]
        || ((behind_q[s] == (probe_q.valid && !probe_q.cancel
                             && (due_q[s] || key_at_or_before(
        key_q[s], probe_q.key
    )))) && (named_q[s] == (probe_q.valid && probe_q.cancel && (probe_q.slot == SlotW'(s)))));
  end

  assign exec_lead = exec_i.key - time_key_q;
  assign inv_exec  = !exec_i.valid
      || (probe_q.valid && (exec_i.cancel == probe_q.cancel) && (exec_i.key == probe_q.key)
          && (exec_i.cancel ? (exec_i.slot == probe_q.slot)
                            : (!exec_lead[WindowBit] && (exec_lead >= KeyW'(Cfg.min_lead)))));

  logic inv_queue;
  logic inv_offer;
  logic inv_running;
  logic inv_read;

  assign inv_queue = (&inv_entry) && (&inv_pair) && (&inv_future) && (&inv_marks) && inv_exec
      && ends_kept;

  assign inv_offer = (offered_i == offer_q)
      && (!offer_q || (valid_i[0] && (job[0].slot == offer_slot_q) && due_i[0] && !killed_i[0]
                       && (offer_i.handle.slot == offer_slot_q)
                       && (offer_i.handle.gen == gen_q[index_t'(offer_slot_q)])
                       && (offer_i.handle.acc == AccId)));

  assign inv_running = (running_i == running_q) && (!eligible_q || (offer_q && (onehot(
      1'b1, offer_slot_q
  ) == cand_q))) && (!kept_q || offer_q) && (!fault_q || kept_q || !offer_q);

  assign inv_read = (!valid_i[0] || ((SlotW'(read_index_i[0]) == job[0].slot)
                                     && (read_gen_i[0] == gen_q[index_t'(job[0].slot)])))
      && (!valid_i[1] || ((SlotW'(read_index_i[1]) == job[1].slot)
                          && (read_gen_i[1] == gen_q[index_t'(job[1].slot)])));

`ifdef FORMAL
  // ==========================================================================
  // Proof form
  // ==========================================================================
`ifdef DISPATCH_PROVE_ENDS
  always_comb begin
    if (rst_ni) begin
      ends_fresh_a : assert (ends_fresh);
      ends_once_a : assert (ends_once);
      ends_drop_a : assert (ends_drop);
      ends_kept_a : assert (ends_kept);
      cancel_alone_a : assert (cancel_removes);
    end
  end
`endif

`ifdef DISPATCH_PROVE_RESET
  always_comb begin
    if (rst_ni) begin
      offers_fault_a : assert (offers_fault);
      offers_reset_a : assert (offers_reset);
    end
  end
`endif

`ifdef DISPATCH_PROVE_OFFERS
  always_comb begin
    if (rst_ni) begin
      offers_load_a : assert (offers_load);
      offers_due_a : assert (offers_due);
      order_offer_a : assert (order_offer);
    end
  end
`endif

`ifdef DISPATCH_PROVE_START
  always_comb begin
    if (rst_ni) begin
      start_load_a : assert (start_load);
      start_offer_a : assert (start_offer);
    end
  end
`endif

`ifdef DISPATCH_INVARIANTS
  always_comb begin
    if (rst_ni) begin
      inv_queue_a : assert (inv_queue);
      inv_offer_a : assert (inv_offer);
      inv_running_a : assert (inv_running);
      inv_read_a : assert (inv_read);
    end
  end
`endif

`ifdef DISPATCH_COVER
  // Fill and drain without a fault
  logic full_now;
  logic filled_q;
  logic drain_cancel_q;
  logic drain_drop_q;
  logic drain_fault_q;

  assign full_now = queued_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q       <= 1'b0;
      drain_cancel_q <= 1'b0;
      drain_drop_q   <= 1'b0;
      drain_fault_q  <= 1'b0;
    end else begin
      filled_q       <= filled_q || full_now;
      drain_cancel_q <= drain_cancel_q || ((filled_q || full_now) && exec_removed_i);
      drain_drop_q   <= drain_drop_q || ((filled_q || full_now) && drop_i);
      drain_fault_q  <= drain_fault_q || ((filled_q || full_now) && fault_i);
    end
  end

  drain_c :
  cover property (@(posedge clk_i) rst_ni && filled_q && drain_cancel_q && drain_drop_q
                                  && !drain_fault_q && (queued_q == '0));

  insert_c :
  cover property (@(posedge clk_i) rst_ni && insert);
  start_c :
  cover property (@(posedge clk_i) rst_ni && start_i);
  done_c :
  cover property (@(posedge clk_i) rst_ni && (end_done != '0));
  eligible_c :
  cover property (@(posedge clk_i) rst_ni && eligible_q && acc_start_valid_i && acc_start_ready_i);
  drop_c :
  cover property (@(posedge clk_i) rst_ni && drop_i);
  reset_end_c :
  cover property (@(posedge clk_i) rst_ni && (end_reset != '0));
  fault_end_c :
  cover property (@(posedge clk_i) rst_ni && (end_fault != '0));
  kill_c :
  cover property (@(posedge clk_i) rst_ni && (end_kill != '0));
  cancel_c :
  cover property (@(posedge clk_i) rst_ni && exec_removed_i);
  cancel_miss_c :
  cover property (@(posedge clk_i) rst_ni && cancel && !exec_removed_i
                                  && (cancel_hit & queued_q) != '0);
  load_next_c :
  cover property (@(posedge clk_i) rst_ni && load_i && front_leaves);
  fault_kept_c :
  cover property (@(posedge clk_i) rst_ni && fault_q && kept_q && acc_start_valid_i);
  reset_offer_c :
  cover property (@(posedge clk_i) rst_ni && acc_reset_i && offer_q);
  full_c :
  cover property (@(posedge clk_i) rst_ni && (queued_q == '1));
  order_c :
  cover property (@(posedge clk_i) rst_ni && insert && (queued_q != '0)
                                  && ((behind_q & queued_q) != queued_q));
  back_to_back_c :
  cover property (@(posedge clk_i) rst_ni && start_i && load_i);
`endif

`else
  // ==========================================================================
  // Simulation form
  // ==========================================================================
  // Every accepted job ends exactly once
  ends_fresh_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert |-> ends_fresh)
  else $error("accelerator %0d: job inserted into live slot %0d", AccIndex, exec_i.slot);

  ends_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ended != '0) |-> ends_once)
  else
    $error(
        "accelerator %0d: end of a job that is not live, or two ends at once: %b", AccIndex, ended
    );

  ends_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ends_kept)
  else $error("accelerator %0d: job lost from the queue and the running jobs", AccIndex);

  ends_drop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_i || front_drops |-> ends_drop)
  else $error("accelerator %0d: drop against the front job's grace", AccIndex);

  cancel_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   cancel || exec_removed_i |-> cancel_removes)
  else
    $error(
        "accelerator %0d: cancel of slot %0d removed %0b against the job's state",
        AccIndex,
        exec_i.slot,
        exec_removed_i
    );

  // Offers
  offers_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> offers_load)
  else
    $error(
        "accelerator %0d: offer of slot %0d loaded before it was due or in a fault",
        AccIndex,
        load_slot_i
    );

  offers_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_start_valid_i |-> offers_due)
  else $error("accelerator %0d: offer of a job that is not due", AccIndex);

  offers_fault_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   fault_i && !(offered_i && !start_i && !acc_reset_i)
                                   |=> !acc_start_valid_i)
  else $error("accelerator %0d: offer loaded in a fault cycle", AccIndex);

  offers_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_reset_i |-> !acc_start_valid_i)
  else $error("accelerator %0d: offer while in reset", AccIndex);

  // Key-then-acceptance order
  order_offer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> order_offer)
  else $error("accelerator %0d: offer of slot %0d ahead of a job before it", AccIndex, load_slot_i);

  // Start
  start_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i || eligible |-> start_load)
  else $error("accelerator %0d: offer load %0b against the due front job", AccIndex, load_i);

  start_offer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  eligible |=> acc_reset_i
                                  || (acc_start_valid_i && (onehot(
      1'b1, offer_i.handle.slot
  ) == $past(
      cand_ok
  ))))
  else
    $error("accelerator %0d: due front job not offered two cycles after its due cycle", AccIndex);

  // Invariants
  inv_queue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_queue)
  else $error("accelerator %0d: queue off the accepted jobs", AccIndex);

  inv_offer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_offer)
  else $error("accelerator %0d: offer register off the front job", AccIndex);

  inv_running_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_running)
  else $error("accelerator %0d: running jobs or offer register off the ghost", AccIndex);

  inv_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_read)
  else $error("accelerator %0d: job word reads off the front positions", AccIndex);
`endif

endmodule
