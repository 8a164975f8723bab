// ============================================================================
// dispatch_queue_bench.sv
// Job queue stimulus, reference model and checks
// ============================================================================
module dispatch_queue_bench
  import sau_dispatch_pkg::*;
#(
    parameter sau_dispatch_cfg_t Cfg       = DispatchFullCfg,
    parameter string             Name      = "full",
    parameter int                NumCycles = 6000,
    parameter bit                LongWait  = 1'b0
) (
    input  logic clk_i,
    output int   passed_o,
    output int   failed_o,
    output logic done_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int Jobs = Cfg.jobs_per_acc;
  localparam int NumSrc = Cfg.num_src;
  localparam int MinLead = Cfg.min_lead;
  localparam int LevelW = SlotW + 1;
  localparam int unsigned KeyMask = 32'h7fff_ffff;
  localparam int unsigned Window = 32'h4000_0000;
  localparam longint WaitMax = (64'd1 << WaitW) - 1;
  localparam longint LateMax = (64'd1 << LateW) - 1;
  localparam logic [AccW-1:0] AccIndex = AccW'(1);
  localparam int MaxShown = 30;
  localparam int SettleLimit = 20000;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                             rst_n;
  logic                [  KeyW-1:0] time_key;
  logic                             fault;
  logic                [NumSrc-1:0] src_reset;
  logic                             acc_reset;
  logic                [LimitW-1:0] grace;
  sau_dispatch_probe_t              probe;
  sau_dispatch_exec_t               exec;
  logic                             exec_removed;
  logic                             start;
  logic                             load;
  logic                [ SlotW-1:0] load_slot;
  logic                             offered;
  logic                [ SlotW-1:0] head_slot;
  logic                [ WaitW-1:0] head_wait;
  logic                [ SlotW-1:0] next_slot    [2];
  logic                             drop;
  logic                [ SlotW-1:0] drop_slot;
  logic                [ LateW-1:0] drop_late;
  logic                [  SrcW-1:0] drop_source;
  logic                [  Jobs-1:0] fault_end;
  logic                [  Jobs-1:0] free;
  logic                [LevelW-1:0] level;

  sau_dispatch_queue #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .time_key_i    (time_key),
      .fault_i       (fault),
      .src_reset_i   (src_reset),
      .acc_reset_i   (acc_reset),
      .grace_i       (grace),
      .probe_i       (probe),
      .exec_i        (exec),
      .exec_removed_o(exec_removed),
      .start_i       (start),
      .load_o        (load),
      .load_slot_o   (load_slot),
      .offered_o     (offered),
      .head_slot_o   (head_slot),
      .head_wait_o   (head_wait),
      .next_slot_o   (next_slot),
      .drop_o        (drop),
      .drop_slot_o   (drop_slot),
      .drop_late_o   (drop_late),
      .drop_source_o (drop_source),
      .fault_end_o   (fault_end),
      .free_o        (free),
      .level_o       (level)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // The queue is a list in queue order. Every job keeps its own due cycle,
  // set in the first cycle after t + 2 whose time reaches its key.
  typedef struct {
    int unsigned slot;
    int unsigned key;
    int unsigned source;
    bit          drop_late;
    bit          due;
    longint      due_cycle;
    bit          killed;
    longint      inserted;
  } job_t;

  localparam int DepNone = 0;
  localparam int DepStart = 1;
  localparam int DepKill = 2;
  localparam int DepDrop = 3;

  job_t   model_q       [$];
  bit     model_offered;
  longint offered_since;
  bit     started_last;

  // Key k is at or before key j, modulo 2^31 over a window of 2^30
  function automatic bit at_or_before(int unsigned k, int unsigned j);
    return ((j - k) & KeyMask) < Window;
  endfunction

  function automatic int find_slot(int unsigned slot);
    foreach (model_q[i]) begin
      if (model_q[i].slot == slot) return i;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Ingress and accelerator stand-ins
  // ==========================================================================
  typedef struct {
    bit          valid;
    bit          cancel;
    int unsigned slot;
    int unsigned key;
    int unsigned source;
    bit          drop_late;
  } request_t;

  bit                       slot_live   [Jobs];
  int unsigned              slot_source [Jobs];
  longint                   free_at     [Jobs];
  int unsigned              alloc_ptr;
  request_t                 exec_next;
  request_t                 req;
  int                       last_slot;
  bit                       hold_frees;
  logic        [NumSrc-1:0] src_history [   4];

  // ==========================================================================
  // Time base
  // ==========================================================================
  logic        [ TimeW-1:0] time_now;
  logic        [ TimeW-1:0] time_prev;
  logic        [ TimeW-1:0] time_prev2;
  int unsigned              frame_len;
  bit                       time_set;
  logic        [ TimeW-1:0] time_value;
  longint                   cycle;
  longint                   first_cycle;

  function automatic logic [TimeW-1:0] step_time(logic [TimeW-1:0] value);
    if (value[CycleW-1:0] + 1 >= frame_len) return {value[TimeW-1:CycleW] + 1'b1, CycleW'(0)};
    return value + 1'b1;
  endfunction

  // ==========================================================================
  // Stimulus settings
  // ==========================================================================
  bit          running;
  bit          directed;
  bit          tracing;
  int          random_cycles;
  int          reset_left;
  int          src_reset_left [NumSrc];
  int          acc_reset_left;
  bit          ready;
  int unsigned grace_value;

  // Random phase settings: rates in percent unless marked per mille
  int          submit_rate;
  int          cancel_rate;
  int          ready_rate;
  int          drop_rate;
  int          equal_rate;
  int          far_rate;
  int          src_reset_pm;
  int          acc_reset_pm;
  int          jump_pm;
  int          fault_pm;
  int          block_reset_pm;
  int          grace_pm;

  // ==========================================================================
  // Results and coverage
  // ==========================================================================
  typedef enum int {
    CovInsert,
    CovEqualKey,
    CovInsertAhead,
    CovWrapKey,
    CovWindowEdge,
    CovWindowRefused,
    CovLeadRefused,
    CovFullRefused,
    CovDueClause,
    CovBehindWaiting,
    CovBackToBack,
    CovReloadDue,
    CovStepDue,
    CovEarlyDue,
    CovOfferConflict,
    CovDropGrace0,
    CovDropGrace,
    CovDropInReset,
    CovKillHead,
    CovKillSweep,
    CovSweepBlocked,
    CovKillOffered,
    CovLoadBlocked,
    CovInsertKilled,
    CovCancelRemoved,
    CovCancelHead,
    CovCancelNew,
    CovCancelLoad,
    CovCancelDrop,
    CovCancelFault,
    CovCancelKilled,
    CovCancelOffered,
    CovCancelGone,
    CovFaultFlush,
    CovFaultOffered,
    CovFaultInsert,
    CovFaultStart,
    CovFaultKilled,
    CovWithdraw,
    CovFull,
    CovWaitSaturated,
    CovLateSaturated,
    CovBlockReset,
    CovNum
  } cov_e;

  int     cov          [CovNum];
  int     phase_errors;
  int     shown;
  longint phase_cycles;

  function automatic void note(cov_e item);
    cov[item]++;
  endfunction

  function automatic void report(string what);
    phase_errors++;
    if (shown < MaxShown) begin
      $display("%s cycle %0d: %s", Name, cycle, what);
      shown++;
    end
  endfunction

  function automatic void compare(string signal, longint expected, logic [63:0] seen,
                                  int width = 64);
    logic [63:0] mask;
    mask = (width >= 64) ? '1 : ((64'd1 << width) - 1);
    if ($isunknown(seen & mask) || ((seen & mask) != (64'(expected) & mask))) begin
      report($sformatf("%s expected %0h, seen %0h", signal, 64'(expected) & mask, seen & mask));
    end
  endfunction

  // ==========================================================================
  // Observed ends, for the directed cases
  // ==========================================================================
  longint obs_load     [Jobs];
  longint obs_drop     [Jobs];
  longint obs_drop_late[Jobs];
  longint obs_free     [Jobs];
  longint obs_fault    [Jobs];
  longint obs_removed  [Jobs];
  longint obs_start    [Jobs];
  int     obs_loads;

  function automatic void clear_observed();
    for (int s = 0; s < Jobs; s++) begin
      obs_load[s]      = -1;
      obs_drop[s]      = -1;
      obs_drop_late[s] = -1;
      obs_free[s]      = -1;
      obs_fault[s]     = -1;
      obs_removed[s]   = -1;
      obs_start[s]     = -1;
    end
    obs_loads = 0;
  endfunction

  function automatic void observe(int unsigned cancel_slot, bit cancel_valid, int start_slot);
    if (load === 1'b1 && !$isunknown(load_slot) && load_slot < Jobs) begin
      obs_load[load_slot] = cycle;
      obs_loads++;
    end
    if (drop === 1'b1 && !$isunknown(drop_slot) && drop_slot < Jobs) begin
      obs_drop[drop_slot]      = cycle;
      obs_drop_late[drop_slot] = drop_late;
    end
    for (int s = 0; s < Jobs; s++) begin
      if (free[s] === 1'b1) obs_free[s] = cycle;
      if (fault_end[s] === 1'b1) obs_fault[s] = cycle;
    end
    if (cancel_valid && exec_removed === 1'b1) obs_removed[cancel_slot] = cycle;
    if (start_slot >= 0) obs_start[start_slot] = cycle;
  endfunction

  // ==========================================================================
  // Resets
  // ==========================================================================
  function automatic void model_reset();
    model_q.delete();
    model_offered = 1'b0;
    started_last  = 1'b0;
    for (int s = 0; s < Jobs; s++) begin
      slot_live[s] = 1'b0;
      free_at[s]   = -1;
    end
    alloc_ptr       = 0;
    exec_next.valid = 1'b0;
    first_cycle     = cycle + 1;
  endfunction

  // ==========================================================================
  // Reference step for one cycle: expected outputs, then the next state
  // ==========================================================================
  function automatic void model_cycle();
    int unsigned            tk;
    int                     size;
    int                     departure;
    int                     candidate;
    bit                     exp_load;
    int                     exp_load_slot;
    bit                     cancel_exec;
    int                     cancel_idx;
    bit                     exp_removed;
    int                     sweep_idx;
    bit                     exp_drop;
    longint                 exp_drop_late;
    logic        [Jobs-1:0] exp_fault_end;
    logic        [Jobs-1:0] exp_free;
    bit                     keep_offer;
    bit                     next_offered;
    bit                     insert;
    job_t                   fresh;
    job_t                   kept          [$];
    int                     start_slot;
    bit                     killed_behind;

    tk   = int'(time_key);
    size = model_q.size();

    // Due marks by T(c - 1)
    foreach (model_q[i]) begin
      if (!model_q[i].due && at_or_before(model_q[i].key, tk)) begin
        model_q[i].due       = 1'b1;
        model_q[i].due_cycle = cycle - 1;
        if (time_prev - time_prev2 > 1 && model_q[i].key != tk) begin
          if (time_prev[CycleW-1:0] == 0 && time_prev[TimeW-1:CycleW] == time_prev2[TimeW-1:CycleW] + 1)
            note(CovReloadDue);
          else note(CovStepDue);
        end
      end
    end

    // Outputs from the state at the start of the cycle
    compare("level_o", size, 64'(level), LevelW);
    compare("offered_o", model_offered, 64'(offered), 1);
    if (size > 0) begin
      longint wait_cycles;
      wait_cycles = model_q[0].due ? cycle - model_q[0].due_cycle : 0;
      if (wait_cycles > WaitMax) begin
        wait_cycles = WaitMax;
        note(CovWaitSaturated);
      end
      compare("head_slot_o", model_q[0].slot, 64'(head_slot), SlotW);
      compare("head_wait_o", wait_cycles, 64'(head_wait), WaitW);
    end
    if (model_offered && size == 0) report("model: offer with an empty queue");
    if (model_offered && model_q[0].killed) report("model: killed job holds the offer");
    if (start && !model_offered) report("bench: start without an offer");
    if (size == Jobs) note(CovFull);

    // Departure at the head
    departure  = DepNone;
    start_slot = -1;
    if (model_offered && start) begin
      departure  = DepStart;
      start_slot = model_q[0].slot;
      if (started_last) note(CovBackToBack);
      if (fault) note(CovFaultStart);
    end else if (size > 0 && model_q[0].killed) begin
      departure = DepKill;
      note(CovKillHead);
    end else if (size > 0 && !model_offered && !fault && model_q[0].drop_late && model_q[0].due
                 && cycle - model_q[0].due_cycle >= longint'(grace) + 2) begin
      departure = DepDrop;
    end
    started_last  = (departure == DepStart);

    // Offer load
    candidate     = (departure != DepNone) ? 1 : 0;
    exp_load      = 1'b0;
    exp_load_slot = 0;
    if ((!model_offered || start) && !fault && !acc_reset && candidate < size) begin
      job_t job;
      job = model_q[candidate];
      if (job.due && !job.killed && !src_reset[job.source]
          && (!job.drop_late || cycle - job.due_cycle <= longint'(grace) + 1)) begin
        exp_load      = 1'b1;
        exp_load_slot = job.slot;
      end else if (job.due && !job.killed && src_reset[job.source]) begin
        note(CovLoadBlocked);
      end
    end

    // Cancel
    cancel_exec = exec.valid && exec.cancel;
    cancel_idx  = cancel_exec ? find_slot(exec.slot) : -1;
    exp_removed = 1'b0;
    if (cancel_exec) begin
      if (cancel_idx < 0) note(CovCancelGone);
      else if (cancel_idx == 0 && model_offered) note(CovCancelOffered);
      else if (model_q[cancel_idx].killed) note(CovCancelKilled);
      else if (fault) note(CovCancelFault);
      else if (exp_load && cancel_idx == candidate) note(CovCancelLoad);
      else if (departure == DepDrop && cancel_idx == 0) note(CovCancelDrop);
      else begin
        exp_removed = 1'b1;
        note(CovCancelRemoved);
        if (cancel_idx == 0) note(CovCancelHead);
        if (model_q[cancel_idx].inserted == cycle - 1) note(CovCancelNew);
      end
    end

    // Kill sweep behind the head
    sweep_idx     = -1;
    killed_behind = 1'b0;
    for (int i = 1; i < size; i++) begin
      if (model_q[i].killed) begin
        killed_behind = 1'b1;
        if (!cancel_exec) sweep_idx = i;
        break;
      end
    end
    if (killed_behind && cancel_exec) note(CovSweepBlocked);
    if (sweep_idx >= 0) note(CovKillSweep);

    // Ends of the cycle
    exp_fault_end = '0;
    exp_free      = '0;
    exp_drop      = (departure == DepDrop);
    exp_drop_late = 0;
    if (departure == DepKill) exp_free[model_q[0].slot] = 1'b1;
    if (sweep_idx >= 0) exp_free[model_q[sweep_idx].slot] = 1'b1;
    if (exp_drop) begin
      exp_drop_late = cycle - model_q[0].due_cycle - 1;
      if (exp_drop_late > LateMax) begin
        exp_drop_late = LateMax;
        note(CovLateSaturated);
      end
      if (grace == 0) note(CovDropGrace0);
      else note(CovDropGrace);
      if (acc_reset) note(CovDropInReset);
    end

    compare("load_o", exp_load, 64'(load), 1);
    if (exp_load) compare("load_slot_o", exp_load_slot, 64'(load_slot), SlotW);
    compare("drop_o", exp_drop, 64'(drop), 1);
    if (exp_drop) begin
      compare("drop_slot_o", model_q[0].slot, 64'(drop_slot), SlotW);
      compare("drop_late_o", exp_drop_late, 64'(drop_late), LateW);
      compare("drop_source_o", model_q[0].source, 64'(drop_source), SrcW);
    end
    compare("exec_removed_o", exp_removed, 64'(exec_removed), 1);

    // Queue after departures and removals
    for (int i = 0; i < size; i++) begin
      if (i == 0 && departure != DepNone) continue;
      if (exp_removed && i == cancel_idx) continue;
      if (i == sweep_idx) continue;
      kept.push_back(model_q[i]);
    end
    keep_offer = model_offered && !start && !acc_reset;
    if (model_offered && !start && acc_reset) note(CovWithdraw);
    if (model_offered && !start && src_reset[model_q[0].source]) note(CovKillOffered);

    // New job of an accepted submit
    insert = exec.valid && !exec.cancel;
    if (insert) begin
      fresh.slot      = exec.slot;
      fresh.key       = exec.key;
      fresh.source    = exec.source;
      fresh.drop_late = exec.drop_late;
      fresh.due       = at_or_before(exec.key, tk);
      fresh.due_cycle = fresh.due ? cycle - 1 : -1;
      fresh.killed    = 1'b0;
      fresh.inserted  = cycle;
      if (fresh.due) note(CovEarlyDue);
      if (src_reset[exec.source]) note(CovInsertKilled);
    end

    // Time fault: every job that did not hold the offer at the start of the
    // cycle leaves, the job inserted now included. A job of a source in
    // reset in this cycle is killed at its end, so it leaves silently.
    if (fault) begin
      job_t flushed[$];
      note(CovFaultFlush);
      if (model_offered) note(CovFaultOffered);
      flushed = kept;
      kept.delete();
      if (model_offered && departure != DepStart) kept.push_back(flushed.pop_front());
      if (insert) begin
        flushed.push_back(fresh);
        note(CovFaultInsert);
        insert = 1'b0;
      end
      foreach (flushed[i]) begin
        if (flushed[i].killed || src_reset[flushed[i].source]) begin
          exp_free[flushed[i].slot] = 1'b1;
          note(CovFaultKilled);
        end else begin
          exp_fault_end[flushed[i].slot] = 1'b1;
        end
      end
    end

    // Insertion: behind every job due by T(t + 2) and every job whose key is
    // at or before the new key, ahead of the rest. The job that holds the
    // offer at the start of t + 5 stays the head.
    if (insert) begin
      int position;
      bit behind;
      bit ordered;
      bit offer_head;
      position = 0;
      ordered  = 1'b1;
      foreach (kept[i]) begin
        bit due_early;
        bit key_first;
        due_early = kept[i].due && kept[i].due_cycle <= cycle - 2;
        key_first = at_or_before(kept[i].key, fresh.key);
        behind    = due_early || key_first;
        if (behind && position != i) ordered = 1'b0;
        if (behind) position++;
        if (due_early && !key_first) note(CovDueClause);
        if (kept[i].key == fresh.key) note(CovEqualKey);
      end
      if (!ordered) report("model: insertion rule gives no single position");
      offer_head = kept.size() > 0 && (keep_offer || exp_load);
      if (position == 0 && offer_head) begin
        position = 1;
        note(CovOfferConflict);
      end
      if (position == 0 && kept.size() > 0) note(CovInsertAhead);
      if (model_offered && !fresh.due && cycle - offered_since >= 2) note(CovBehindWaiting);
      if (fresh.key < tk) note(CovWrapKey);
      kept.insert(position, fresh);
      note(CovInsert);
    end

    compare("fault_end_o", exp_fault_end, 64'(fault_end), Jobs);
    compare("free_o", exp_free, 64'(free), Jobs);

    // Offer flag and kill marks at the end of the cycle
    next_offered = exp_load || keep_offer;
    if (exp_load && (kept.size() == 0 || kept[0].slot != exp_load_slot)) begin
      report("model: loaded job is not the head");
    end
    foreach (kept[i]) begin
      if (src_reset[kept[i].source] && !(i == 0 && next_offered)) kept[i].killed = 1'b1;
    end
    if (exp_load) offered_since = cycle + 1;

    if (kept.size() > 0) compare("next_slot_o[0]", kept[0].slot, 64'(next_slot[0]), SlotW);
    if (kept.size() > 1) compare("next_slot_o[1]", kept[1].slot, 64'(next_slot[1]), SlotW);

    observe(exec.slot, cancel_exec, start_slot);

    // Slot bookkeeping of the ingress and response unit
    if (exp_removed) slot_live[exec.slot] = 1'b0;
    for (int s = 0; s < Jobs; s++) begin
      if (exp_free[s]) slot_live[s] = 1'b0;
      if (exp_fault_end[s]) free_at[s] = cycle + 2 + (directed ? 0 : $urandom_range(12, 0));
    end
    if (exp_drop) free_at[model_q[0].slot] = cycle + 2 + (directed ? 0 : $urandom_range(12, 0));
    if (start_slot >= 0) free_at[start_slot] = cycle + 3 + (directed ? 0 : $urandom_range(30, 0));
    for (int s = 0; s < Jobs; s++) begin
      if (free_at[s] >= 0 && free_at[s] <= cycle && !hold_frees) begin
        slot_live[s] = 1'b0;
        free_at[s]   = -1;
      end
    end

    model_q       = kept;
    model_offered = next_offered;
  endfunction

  // ==========================================================================
  // Random stimulus
  // ==========================================================================
  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit chance_pm(int per_mille);
    return $urandom_range(999, 0) < per_mille;
  endfunction

  function automatic int unsigned pick_key(int unsigned base);
    int unsigned lead;
    int          choice;
    if (chance(equal_rate) && model_q.size() > 0) begin
      job_t job;
      job = model_q[$urandom_range(model_q.size()-1, 0)];
      if (!job.due) return job.key;
    end
    choice = $urandom_range(99, 0);
    if (choice < far_rate) begin
      lead = $urandom_range(Window - 1, 3 * frame_len);
    end else begin
      choice = $urandom_range(99, 0);
      if (choice < 30) lead = $urandom_range(MinLead + 30, MinLead);
      else if (choice < 55) lead = $urandom_range(400, MinLead);
      else if (choice < 70) lead = $urandom_range(3 * frame_len, 400);
      else if (choice < 78) begin
        // A key past the frame end, made due by the frame reload
        return {base[KeyW-1:CycleW], CycleW'(frame_len + $urandom_range(2000, 0))};
      end else if (choice < 84) lead = Window - $urandom_range(64, 1);
      else if (choice < 88) lead = Window + $urandom_range(64, 0);
      else if (choice < 94) lead = $urandom_range(MinLead - 1, 0);
      else lead = -$urandom_range(2000, 1);
    end
    return (base + lead) & KeyMask;
  endfunction

  function automatic int unsigned pick_cancel_slot();
    int choice;
    int live[$];
    choice = $urandom_range(99, 0);
    if (model_q.size() > 0 && choice < 45) begin
      return model_q[$urandom_range(model_q.size()-1, 0)].slot;
    end
    if (model_q.size() > 0 && choice < 65) begin
      return model_q[$urandom_range((model_q.size()>1)?1 : 0, 0)].slot;
    end
    for (int s = 0; s < Jobs; s++) if (slot_live[s]) live.push_back(s);
    if (live.size() > 0 && choice < 85) return live[$urandom_range(live.size()-1, 0)];
    return $urandom_range(Jobs - 1, 0);
  endfunction

  function automatic void plan_random();
    // Block reset
    if (reset_left == 0 && chance_pm(block_reset_pm)) reset_left = $urandom_range(3, 1);

    // Time steps, legal and faulty
    if (chance_pm(fault_pm)) begin
      time_set = 1'b1;
      case ($urandom_range(
          3, 0
      ))
        0: time_value = time_now - $urandom_range(8, 1);
        1: time_value = time_now - {$urandom, $urandom};
        2: time_value = time_now + (64'd1 << 30) + $urandom_range(1000, 0);
        default: time_value = {$urandom, $urandom};
      endcase
    end else if (chance_pm(jump_pm)) begin
      time_set = 1'b1;
      case ($urandom_range(
          4, 0
      ))
        0: time_value = time_now + $urandom_range(3 * frame_len, 2);
        1: time_value = time_now + Window - $urandom_range(1000, 1);
        2: time_value = time_now + $urandom_range(Window - 1, 1);
        3: time_value = time_now;
        default: time_value = {time_now[TimeW-1:CycleW] + 1'b1, CycleW'($urandom_range(50, 0))};
      endcase
    end

    // Source and accelerator resets
    if (chance_pm(src_reset_pm)) begin
      int source;
      source = $urandom_range(NumSrc - 1, 0);
      if (model_q.size() > 0 && chance(70)) begin
        source = model_q[$urandom_range(model_q.size()-1, 0)].source;
      end
      src_reset_left[source] = $urandom_range(4, 1);
    end
    if (acc_reset_left == 0 && chance_pm(acc_reset_pm)) acc_reset_left = $urandom_range(6, 1);

    if (chance_pm(grace_pm)) begin
      case ($urandom_range(
          4, 0
      ))
        0: grace_value = 0;
        1: grace_value = 1;
        2: grace_value = $urandom_range(4, 2);
        3: grace_value = $urandom_range(40, 0);
        default: grace_value = (chance(10)) ? 65535 : $urandom_range(200, 0);
      endcase
    end

    ready = chance(ready_rate);

    // One request reaches its lead or handle check
    req.valid = 1'b0;
    if (chance(submit_rate)) begin
      req.valid     = 1'b1;
      req.cancel    = 1'b0;
      req.source    = $urandom_range(NumSrc - 1, 0);
      req.key       = pick_key(time_now[KeyW-1:0]);
      req.drop_late = chance(drop_rate);
    end else if (chance(cancel_rate)) begin
      req.valid  = 1'b1;
      req.cancel = 1'b1;
      req.slot   = pick_cancel_slot();
      req.source = slot_source[req.slot];
      if (chance(5)) req.source = $urandom_range(NumSrc - 1, 0);
    end
  endfunction

  // ==========================================================================
  // Drive one cycle
  // ==========================================================================
  function automatic void drive_cycle();
    bit          in_first;
    bit          accepted;
    logic [63:0] noise;

    time_prev2  = time_prev;
    time_prev   = time_now;
    time_now    = time_set ? time_value : step_time(time_now);
    time_set    = 1'b0;

    // Fields of an idle transfer carry noise
    noise       = {$urandom, $urandom};
    probe       = noise[$bits(probe)-1:0];
    noise       = {$urandom, $urandom};
    exec        = noise[$bits(exec)-1:0];
    probe.valid = 1'b0;
    exec.valid  = 1'b0;
    start       = 1'b0;

    if (reset_left > 0) begin
      reset_left--;
      rst_n     = 1'b0;
      time_key  = '0;
      fault     = 1'b0;
      src_reset = '1;
      acc_reset = 1'b1;
      grace     = LimitW'(grace_value);
      model_reset();
      note(CovBlockReset);
      for (int s = 0; s < NumSrc; s++) src_reset_left[s] = 0;
      acc_reset_left = 0;
      for (int i = 0; i < 4; i++) src_history[i] = '1;
      req.valid = 1'b0;
      return;
    end

    rst_n = 1'b1;
    in_first = (cycle == first_cycle);
    time_key = time_prev[KeyW-1:0];
    fault    = (cycle >= first_cycle + 2)
        && (time_prev < time_prev2 || time_prev - time_prev2 >= 64'(Window));
    for (int s = 0; s < NumSrc; s++) begin
      src_reset[s] = in_first || src_reset_left[s] > 0;
      if (src_reset_left[s] > 0) src_reset_left[s]--;
    end
    acc_reset = in_first || acc_reset_left > 0;
    if (acc_reset_left > 0) acc_reset_left--;
    grace = LimitW'(grace_value);
    for (int i = 3; i > 0; i--) src_history[i] = src_history[i-1];
    src_history[0] = src_reset;

    // Request in t + 4
    if (exec_next.valid) begin
      exec.valid  = 1'b1;
      exec.cancel = exec_next.cancel;
      exec.acc    = AccIndex;
      exec.slot   = SlotW'(exec_next.slot);
      exec.source = SrcW'(exec_next.source);
      if (!exec_next.cancel) begin
        exec.key       = KeyW'(exec_next.key);
        exec.drop_late = exec_next.drop_late;
      end
    end
    exec_next.valid = 1'b0;

    // Request in t + 3. Its source must have been out of reset from t on.
    last_slot = -1;
    if (req.valid && cycle >= first_cycle + 4) begin
      bit source_ok;
      source_ok = 1'b1;
      for (int i = 0; i < 4; i++) if (src_history[i][req.source]) source_ok = 1'b0;
      probe.valid  = 1'b1;
      probe.cancel = req.cancel;
      probe.acc    = AccIndex;
      if (req.cancel) begin
        probe.slot = SlotW'(req.slot);
        accepted   = source_ok && slot_live[req.slot] && slot_source[req.slot] == req.source;
        if (accepted) begin
          exec_next       = req;
          exec_next.valid = 1'b1;
        end
      end else begin
        int unsigned lead;
        int          slot;
        probe.key = KeyW'(req.key);
        lead      = (req.key - int'(time_key)) & KeyMask;
        slot      = -1;
        for (int i = 0; i < Jobs; i++) begin
          int unsigned s;
          s = (alloc_ptr + i) % Jobs;
          if (!slot_live[s]) begin
            slot = s;
            break;
          end
        end
        if (lead < MinLead) note(CovLeadRefused);
        else if (lead >= Window) note(CovWindowRefused);
        else if (slot < 0) note(CovFullRefused);
        else if (source_ok) begin
          if (lead >= Window - 1024) note(CovWindowEdge);
          slot_live[slot]   = 1'b1;
          slot_source[slot] = req.source;
          free_at[slot]     = -1;
          alloc_ptr         = (slot + 1) % Jobs;
          exec_next         = req;
          exec_next.valid   = 1'b1;
          exec_next.slot    = slot;
          last_slot         = slot;
        end
      end
    end
    req.valid = 1'b0;

    // Start handshake of the presented offer
    start = model_offered && !acc_reset && ready;
  endfunction

  // One line a cycle with +trace
  function automatic void trace_cycle();
    string line;
    line = $sformatf(
        "%s %0d: rst %b key %h fault %b src %h acc %b grace %0d",
        Name,
        cycle,
        rst_n,
        time_key,
        fault,
        src_reset,
        acc_reset,
        grace
    );
    if (probe.valid) begin
      line = {
        line,
        $sformatf(
            " probe %s key %h slot %0d", probe.cancel ? "cancel" : "submit", probe.key, probe.slot
        )
      };
    end
    if (exec.valid) begin
      line = {
        line,
        $sformatf(
            " exec %s slot %0d key %h source %0d late %b",
            exec.cancel ? "cancel" : "submit",
            exec.slot,
            exec.key,
            exec.source,
            exec.drop_late
        )
      };
    end
    line = {
      line,
      $sformatf(
          " start %b | level %0d offered %b head %0d wait %0d load %b/%0d",
          start,
          level,
          offered,
          head_slot,
          head_wait,
          load,
          load_slot
      )
    };
    line = {
      line,
      $sformatf(
          " drop %b/%0d removed %b fault_end %h free %h",
          drop,
          drop_slot,
          exec_removed,
          fault_end,
          free
      )
    };
    foreach (model_q[i]) begin
      line = {
        line,
        $sformatf(
            " [%0d %h%s%s]",
            model_q[i].slot,
            model_q[i].key,
            model_q[i].due ? " due" : "",
            model_q[i].killed ? " killed" : ""
        )
      };
    end
    $display("%s", line);
  endfunction

  // Checks at the falling edge, after the inputs of the cycle have settled
  always @(negedge clk_i) begin
    if (running) begin
      if (!directed) plan_random();
      drive_cycle();
      #1;
      if (tracing) trace_cycle();
      if (rst_n) begin
        model_cycle();
        phase_cycles++;
      end
      cycle++;
    end
  end

  // ==========================================================================
  // Directed helpers
  // ==========================================================================
  task automatic tick(int count = 1);
    repeat (count) begin
      @(posedge clk_i);
      #1;
    end
  endtask

  function automatic void expect_that(bit ok, string what);
    if (!ok) report(what);
  endfunction

  function automatic void expect_cycle(string what, longint seen, longint expected);
    if (seen != expected) report($sformatf("%s in cycle %0d, expected %0d", what, seen, expected));
  endfunction

  // Time of the current cycle, given as frame and cycle in the frame
  function automatic void put_time(longint frame, int unsigned in_frame);
    time_set   = 1'b1;
    time_value = {frame[TimeW-CycleW-1:0], CycleW'(in_frame)};
  endfunction

  // Key relative to the time that the lead check of this cycle uses
  function automatic int unsigned key_ahead(int lead);
    return (time_now[KeyW-1:0] + lead) & KeyMask;
  endfunction

  task automatic submit_key(int unsigned key, int source, bit late, output int slot);
    req.valid     = 1'b1;
    req.cancel    = 1'b0;
    req.key       = key;
    req.source    = source;
    req.drop_late = late;
    @(negedge clk_i);
    #2;
    slot = last_slot;
    @(posedge clk_i);
    #1;
  endtask

  task automatic submit(int lead, int source, bit late, output int slot);
    submit_key(key_ahead(lead), source, late, slot);
  endtask

  task automatic cancel(int slot);
    req.valid  = 1'b1;
    req.cancel = 1'b1;
    req.slot   = slot;
    req.source = slot_source[slot];
    tick();
  endtask

  task automatic settle();
    int waited;
    directed       = 1'b1;
    ready          = 1'b1;
    hold_frees     = 1'b0;
    acc_reset_left = 0;
    for (int s = 0; s < NumSrc; s++) src_reset_left[s] = 0;
    waited = 0;
    while (waited < SettleLimit) begin
      bit busy;
      busy = model_q.size() > 0;
      for (int s = 0; s < Jobs; s++) if (slot_live[s]) busy = 1'b1;
      if (!busy) break;
      // Far keys are brought due by a legal forward step
      if (waited % 200 == 199) begin
        time_set   = 1'b1;
        time_value = time_now + Window / 2;
      end
      tick();
      waited++;
    end
    if (waited >= SettleLimit) report("queue did not drain");
    tick(3);
    clear_observed();
  endtask

  // Fresh time at the start of a frame, frames of the given length
  task automatic start_case(int unsigned length);
    settle();
    frame_len   = length;
    grace_value = 0;
    ready       = 1'b1;
    put_time(longint'($urandom_range(1000, 0)) << 8 | 64'h10, 100);
    tick(2);
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  // Equal keys keep acceptance order and start back to back. An earlier key
  // submitted last still goes first.
  task automatic case_order();
    int          first;
    int          second;
    int          third;
    int          early;
    longint      due;
    int unsigned key;
    start_case(4000);
    key = key_ahead(40);
    due = cycle - 1 + 40;
    submit_key(key, 0, 1'b0, first);
    submit_key(key, 1 % NumSrc, 1'b0, second);
    submit_key(key, 0, 1'b0, third);
    submit_key((key - 2) & KeyMask, 1 % NumSrc, 1'b0, early);
    tick(60);
    expect_cycle("early key loaded", obs_load[early], due - 1);
    expect_cycle("first equal key loaded", obs_load[first], due + 1);
    expect_cycle("second equal key loaded", obs_load[second], due + 2);
    expect_cycle("third equal key loaded", obs_load[third], due + 3);
  endtask

  // Keys on both sides of the 2^31 wrap, one of them past the frame end
  task automatic case_wrap();
    int     first_key;
    int     skipped;
    int     wrapped;
    int     equal;
    longint reload;
    longint frame;
    start_case(3000);
    frame = (longint'($urandom_range(1000, 1)) << 8) | 64'hff;
    put_time(frame, 3000 - 30);
    reload = cycle + 30;
    tick();
    submit_key({8'hff, CycleW'(3000 - 5)}, 0, 1'b0, first_key);
    submit_key({8'h00, CycleW'(3)}, 1 % NumSrc, 1'b0, wrapped);
    submit_key({8'hff, CycleW'(3000 + 100)}, 0, 1'b0, skipped);
    submit_key({8'h00, CycleW'(3)}, 0, 1'b0, equal);
    tick(50);
    expect_cycle("key before the wrap loaded", obs_load[first_key], reload - 4);
    expect_cycle("key past the frame end loaded", obs_load[skipped], reload + 1);
    expect_cycle("key after the wrap loaded", obs_load[wrapped], reload + 4);
    expect_cycle("equal key after the wrap loaded", obs_load[equal], reload + 5);
  endtask

  // Lead limits, and a due job that the window compare no longer sees as
  // due stays ahead of a new key
  task automatic case_window();
    int slot;
    int waiting;
    int far;
    int late;
    start_case(4000);
    submit(MinLead - 1, 0, 1'b0, slot);
    expect_that(slot < 0, "lead 15 accepted");
    submit(0, 0, 1'b0, slot);
    expect_that(slot < 0, "lead 0 accepted");
    submit(int'(Window), 0, 1'b0, slot);
    expect_that(slot < 0, "lead 2^30 accepted");
    acc_reset_left = 100000;
    submit(MinLead, 0, 1'b0, waiting);
    expect_that(waiting >= 0, "lead 16 refused");
    submit(int'(Window) - 1, 1 % NumSrc, 1'b0, far);
    expect_that(far >= 0, "lead 2^30 - 1 refused");
    tick(30);
    time_set   = 1'b1;
    time_value = time_now + Window - 64;
    tick(150);
    submit(100, 0, 1'b0, late);
    expect_that(late >= 0, "lead 100 refused");
    tick(3);
    acc_reset_left = 0;
    tick(120);
    expect_that(
        obs_load[waiting] >= 0 && obs_load[far] > obs_load[waiting]
                && obs_load[late] > obs_load[far],
        $sformatf(
        "loads of the waiting, far and late jobs in cycles %0d, %0d, %0d",
        obs_load[waiting],
        obs_load[far],
        obs_load[late]
        ));
  endtask

  // New keys, far and near, while a due head waits on a busy accelerator
  task automatic case_busy();
    int head;
    int near;
    int far;
    int soon;
    start_case(4000);
    ready = 1'b0;
    submit(20, 0, 1'b0, head);
    submit(30, 1 % NumSrc, 1'b0, near);
    tick(40);
    expect_that(obs_load[head] >= 0, "due head not offered");
    submit(800, 0, 1'b0, far);
    submit(MinLead, 1 % NumSrc, 1'b0, soon);
    tick(40);
    ready = 1'b1;
    tick(900);
    expect_that(
        obs_load[near] > obs_load[head] && obs_load[soon] > obs_load[near]
                && obs_load[far] > obs_load[soon],
        $sformatf(
        "loads of head, near, soon and far in cycles %0d, %0d, %0d, %0d",
        obs_load[head],
        obs_load[near],
        obs_load[soon],
        obs_load[far]
        ));
  endtask

  // Keys past the frame end are due in the first cycle of the next frame
  task automatic case_reload();
    int     skipped;
    int     last;
    int     next;
    int     highest;
    longint reload;
    longint frame;
    start_case(300);
    frame = longint'($urandom_range(1000, 1)) << 8;
    put_time(frame, 200);
    reload = cycle + 100;
    tick();
    submit_key({frame[7:0], CycleW'(350)}, 0, 1'b0, skipped);
    submit_key({frame[7:0], CycleW'(299)}, 1 % NumSrc, 1'b0, last);
    submit_key({frame[7:0] + 8'd1, CycleW'(0)}, 0, 1'b0, next);
    submit_key({frame[7:0], {CycleW{1'b1}}}, 1 % NumSrc, 1'b0, highest);
    tick(110);
    expect_cycle("last key of the frame loaded", obs_load[last], reload);
    expect_cycle("skipped key loaded", obs_load[skipped], reload + 1);
    expect_cycle("highest skipped key loaded", obs_load[highest], reload + 2);
    expect_cycle("first key of the next frame loaded", obs_load[next], reload + 3);
  endtask

  // A key due by T(t + 3), through a frame reload and through a forward step
  task automatic case_early();
    int     job;
    int     other;
    longint probe_cycle;
    longint frame;
    start_case(300);
    frame = longint'($urandom_range(1000, 1)) << 8;

    // Alone: offered from t + 6
    put_time(frame, 280);
    tick(20);
    probe_cycle = cycle;
    submit_key({frame[7:0], CycleW'(319)}, 0, 1'b0, job);
    tick(10);
    expect_cycle("job due before insertion loaded", obs_load[job], probe_cycle + 2);

    // Forward step between t + 2 and t + 3
    tick(20);
    probe_cycle = cycle;
    time_set    = 1'b1;
    time_value  = time_now + 1000;
    submit(500, 1 % NumSrc, 1'b0, job);
    tick(10);
    expect_cycle("job due by a forward step loaded", obs_load[job], probe_cycle + 2);

    // Behind a job loaded in t + 4 with a later key that the same reload
    // made due
    settle();
    frame_len = 300;
    frame     = frame + 256;
    put_time(frame, 260);
    probe_cycle = cycle + 40;
    tick();
    submit_key({frame[7:0], CycleW'(330)}, 0, 1'b0, other);
    tick(int'(probe_cycle - cycle));
    submit_key({frame[7:0], CycleW'(319)}, 1 % NumSrc, 1'b0, job);
    tick(10);
    expect_cycle("job with the later key loaded", obs_load[other], probe_cycle + 1);
    expect_cycle("job with the earlier key loaded", obs_load[job], probe_cycle + 2);
  endtask

  // Drops at GRACE 0 and 3, on a busy accelerator and in accelerator reset
  task automatic case_drop();
    int     head;
    int     job;
    longint due;
    start_case(4000);

    // GRACE 3: loaded when c - d = 4 at the start of the head
    grace_value = 3;
    ready       = 1'b0;
    submit(20, 0, 1'b0, head);
    due = cycle - 2 + 20;
    submit(19, 1 % NumSrc, 1'b1, job);
    tick(int'(due - cycle) + 4);
    ready = 1'b1;
    tick(6);
    expect_cycle("late job loaded at the grace limit", obs_load[job], due + 4);
    expect_that(obs_drop[job] < 0, "job dropped at the grace limit");

    // GRACE 3: one cycle later it drops instead, lateness 5
    settle();
    grace_value = 3;
    ready       = 1'b0;
    submit(20, 0, 1'b0, head);
    due = cycle - 2 + 20;
    submit(19, 1 % NumSrc, 1'b1, job);
    tick(int'(due - cycle) + 5);
    ready = 1'b1;
    tick(6);
    expect_that(obs_load[job] < 0, "job loaded past the grace limit");
    expect_cycle("job dropped", obs_drop[job], due + 6);
    expect_cycle("drop lateness", obs_drop_late[job], 5);

    // GRACE 0 in accelerator reset: drop at d + 2, lateness 1
    settle();
    grace_value    = 0;
    acc_reset_left = 100;
    submit(30, 0, 1'b1, job);
    due = cycle - 2 + 30;
    tick(40);
    expect_cycle("job dropped in accelerator reset", obs_drop[job], due + 2);
    expect_cycle("drop lateness", obs_drop_late[job], 1);

    // GRACE 0 on a free accelerator: loaded at d + 1, never dropped
    settle();
    grace_value = 0;
    submit(30, 0, 1'b1, job);
    due = cycle - 2 + 30;
    tick(40);
    expect_cycle("job loaded in time", obs_load[job], due + 1);
    expect_that(obs_drop[job] < 0, "job dropped in time");
  endtask

  // Kills of the head, behind it, and the sweep blocked by cancels
  task automatic case_kill();
    int     head;
    int     first;
    int     second;
    int     other;
    int     running_job;
    longint due;
    longint kill_cycle;
    start_case(4000);

    // Head
    submit(300, 0, 1'b0, head);
    tick(3);
    kill_cycle        = cycle;
    src_reset_left[0] = 1;
    tick(4);
    expect_cycle("killed head left", obs_free[head], kill_cycle + 1);

    // Behind the head
    if (NumSrc > 1 && Jobs >= 4) begin
      settle();
      submit(300, 0, 1'b0, head);
      submit(310, 1, 1'b0, first);
      submit(320, 0, 1'b0, other);
      tick(3);
      kill_cycle        = cycle;
      src_reset_left[1] = 1;
      tick(4);
      expect_cycle("killed job behind the head left", obs_free[first], kill_cycle + 1);
      expect_that(obs_free[head] < 0 && obs_free[other] < 0, "live job freed");

      // Sweep blocked by cancels of a running job, then by a cancel of a
      // killed job
      settle();
      hold_frees = 1'b1;
      submit(20, 0, 1'b0, running_job);
      tick(25);
      submit(300, 0, 1'b0, head);
      submit(310, 1, 1'b0, first);
      submit(320, 1, 1'b0, second);
      tick(3);
      kill_cycle        = cycle;
      src_reset_left[1] = 1;
      cancel(running_job);
      cancel(running_job);
      cancel(running_job);
      cancel(running_job);
      cancel(second);
      tick(6);
      expect_cycle("first killed job left", obs_free[first], kill_cycle + 6);
      expect_cycle("second killed job left", obs_free[second], kill_cycle + 7);
      expect_that(obs_removed[second] < 0 && obs_removed[running_job] < 0, "cancel removed a job");
      hold_frees = 1'b0;
    end

    // Source reset in the load cycle: no load, then the kill
    settle();
    submit(30, 0, 1'b0, head);
    due = cycle - 2 + 30;
    tick(int'(due + 1 - cycle));
    kill_cycle        = cycle;
    src_reset_left[0] = 1;
    tick(4);
    expect_that(obs_load[head] < 0, "job of a source in reset loaded");
    expect_cycle("job killed in its load cycle left", obs_free[head], kill_cycle + 1);

    // Offered head with its source in reset goes on, until a withdrawal
    settle();
    ready = 1'b0;
    submit(20, 0, 1'b0, head);
    tick(25);
    src_reset_left[0] = 3;
    tick(5);
    expect_that(obs_free[head] < 0, "offered job killed");
    kill_cycle        = cycle;
    src_reset_left[0] = 1;
    acc_reset_left    = 1;
    tick(4);
    expect_cycle("withdrawn job of a source in reset left", obs_free[head], kill_cycle + 1);

    // Submit whose source enters reset in t + 4
    settle();
    submit(300, 0, 1'b0, head);
    kill_cycle        = cycle;
    src_reset_left[0] = 1;
    tick(4);
    expect_cycle("job inserted killed left", obs_free[head], kill_cycle + 1);
  endtask

  // Cancels that remove their job, and cancels meeting a load, a drop and a
  // time fault
  task automatic case_cancel();
    int     head;
    int     middle;
    int     last;
    longint due;
    start_case(4000);

    // Middle, head, and the job inserted in the cycle before
    submit(300, 0, 1'b0, head);
    submit(310, 1 % NumSrc, 1'b0, middle);
    submit(320, 0, 1'b0, last);
    cancel(middle);
    tick();
    expect_that(obs_removed[middle] >= 0, "cancel of a queued job failed");
    cancel(head);
    tick();
    expect_that(obs_removed[head] >= 0, "cancel of the head failed");
    submit(330, 0, 1'b0, middle);
    cancel(middle);
    tick();
    expect_that(obs_removed[middle] >= 0, "cancel of a new job failed");

    // Load
    settle();
    submit(30, 0, 1'b0, head);
    due = cycle - 2 + 30;
    tick(int'(due - cycle));
    cancel(head);
    tick(3);
    expect_cycle("job loaded against a cancel", obs_load[head], due + 1);
    expect_that(obs_removed[head] < 0, "cancel removed a loading job");

    // Offered job
    settle();
    ready = 1'b0;
    submit(20, 0, 1'b0, head);
    tick(25);
    cancel(head);
    tick(3);
    expect_that(obs_removed[head] < 0, "cancel removed an offered job");
    ready = 1'b1;

    // Drop
    settle();
    acc_reset_left = 100;
    submit(30, 0, 1'b1, head);
    due = cycle - 2 + 30;
    tick(int'(due - cycle) + 1);
    cancel(head);
    tick(3);
    expect_cycle("job dropped against a cancel", obs_drop[head], due + 2);
    expect_that(obs_removed[head] < 0, "cancel removed a dropping job");

    // Time fault
    settle();
    submit(300, 0, 1'b0, head);
    submit(310, 0, 1'b0, middle);
    time_set   = 1'b1;
    time_value = time_now - 5;
    cancel(middle);
    tick(3);
    expect_that(obs_removed[middle] < 0, "cancel removed a job in a fault");
    expect_that(obs_fault[middle] >= 0 && obs_fault[head] >= 0, "fault left a job queued");
  endtask

  // Fault flush around an offered head, and a start in the fault cycle
  task automatic case_fault();
    int     head;
    int     behind;
    int     other;
    int     late;
    longint fault_cycle;
    start_case(4000);

    ready = 1'b0;
    submit(20, 0, 1'b0, head);
    submit(300, 1 % NumSrc, 1'b0, behind);
    tick(25);
    expect_that(obs_load[head] >= 0, "head not offered");
    fault_cycle = cycle + 1;
    time_set    = 1'b1;
    time_value  = time_now - 1;
    submit(310, 0, 1'b0, late);
    tick(3);
    expect_cycle("job behind the offered head ended by the fault", obs_fault[behind], fault_cycle);
    expect_cycle("job inserted in the fault cycle ended", obs_fault[late], fault_cycle);
    expect_that(obs_fault[head] < 0, "offered head ended by the fault");
    ready = 1'b1;
    tick(3);
    expect_that(obs_start[head] > fault_cycle, "offered head did not start after the fault");

    // Start in the fault cycle: nothing loads behind it
    settle();
    ready = 1'b0;
    submit(20, 0, 1'b0, head);
    submit(20, 0, 1'b0, behind);
    tick(25);
    time_set   = 1'b1;
    time_value = time_now + Window;
    tick();
    fault_cycle = cycle;
    ready       = 1'b1;
    tick(3);
    expect_cycle("head started in the fault cycle", obs_start[head], fault_cycle);
    expect_cycle("due job behind it ended by the fault", obs_fault[behind], fault_cycle);
    expect_that(obs_load[behind] < 0, "offer loaded in a fault cycle");

    // Fault in a cycle in which a source is in reset
    if (NumSrc > 1) begin
      settle();
      submit(300, 0, 1'b0, head);
      submit(310, 1, 1'b0, other);
      submit(320, 0, 1'b0, behind);
      tick(2);
      time_set   = 1'b1;
      time_value = time_now - 100;
      tick();
      fault_cycle       = cycle;
      src_reset_left[0] = 1;
      tick(3);
      expect_cycle("job of a source in reset freed by the fault", obs_free[head], fault_cycle);
      expect_cycle("job of a source in reset freed by the fault", obs_free[behind], fault_cycle);
      expect_cycle("job ended by the fault", obs_fault[other], fault_cycle);
    end
  endtask

  // Accelerator reset withdraws the offer; the job is offered again
  task automatic case_withdraw();
    int     head;
    longint reset_cycle;
    start_case(4000);
    ready = 1'b0;
    submit(20, 0, 1'b0, head);
    tick(25);
    reset_cycle    = cycle;
    acc_reset_left = 3;
    tick(1);
    expect_that(offered === 1'b0, "offer kept through the accelerator reset");
    tick(6);
    expect_cycle("withdrawn job loaded again", obs_load[head], reset_cycle + 3);
    ready = 1'b1;
  endtask

  // Full queue of far keys, then a refused submit, then drained in key order
  task automatic case_full();
    int slots[$];
    int slot;
    start_case(4000);
    acc_reset_left = 100000;
    for (int i = 0; i < Jobs; i++) begin
      submit(5000 + 37 * ((i * 7) % Jobs), i % NumSrc, 1'b0, slot);
      slots.push_back(slot);
    end
    tick(2);
    expect_that(level === LevelW'(Jobs), $sformatf("level %0d with a full queue", level));
    submit(6000, 0, 1'b0, slot);
    expect_that(slot < 0, "submit accepted with every slot live");
    acc_reset_left = 0;
    tick(7000);
  endtask

  // Waits and drop lateness past their saturation
  task automatic case_saturation();
    int job;
    int head;
    start_case(4000);
    grace_value    = 65535;
    acc_reset_left = 140000;
    submit(20, 0, 1'b1, job);
    submit(20, 0, 1'b0, head);
    tick(140000);
    acc_reset_left = 0;
    tick(20);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  function automatic void require(cov_e item);
    if (cov[item] == 0) report($sformatf("no %s in this phase", item.name()));
  endfunction

  function automatic void clear_coverage();
    for (int i = 0; i < CovNum; i++) cov[i] = 0;
    phase_cycles = 0;
  endfunction

  task automatic finish_phase(string phase);
    string seen;
    seen = "";
    for (int i = 0; i < CovNum; i++) begin
      cov_e item;
      item = cov_e'(i);
      if (cov[i] > 0) seen = {seen, $sformatf(" %s=%0d", item.name(), cov[i])};
    end
    $display("%s %s: %0d cycles,%s", Name, phase, phase_cycles, seen);
    if (phase_errors == 0) begin
      passed_o++;
      $display("%s %s: pass", Name, phase);
    end else begin
      failed_o++;
      $display("%s %s: FAIL, %0d mismatches", Name, phase, phase_errors);
    end
    phase_errors = 0;
    clear_coverage();
  endtask

  task automatic run_random(int count);
    directed = 1'b0;
    tick(count);
    settle();
  endtask

  function automatic void default_rates();
    submit_rate    = 40;
    cancel_rate    = 20;
    ready_rate     = 60;
    drop_rate      = 40;
    equal_rate     = 15;
    far_rate       = 3;
    src_reset_pm   = 10;
    acc_reset_pm   = 8;
    jump_pm        = 4;
    fault_pm       = 1;
    block_reset_pm = 0;
    grace_pm       = 10;
  endfunction

  initial begin
    passed_o     = 0;
    failed_o     = 0;
    done_o       = 1'b0;
    phase_errors = 0;
    shown        = 0;
    cycle        = 0;
    running      = 1'b0;
    directed     = 1'b0;
    tracing      = $test$plusargs("trace");
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = NumCycles;
    hold_frees  = 1'b0;
    time_set    = 1'b0;
    req.valid   = 1'b0;
    frame_len   = $urandom_range(3000, 300);
    grace_value = $urandom_range(8, 0);
    time_now    = {$urandom, $urandom};
    time_prev   = time_now;
    time_prev2  = time_now;
    ready       = 1'b0;
    for (int s = 0; s < Jobs; s++) slot_source[s] = 0;
    for (int s = 0; s < NumSrc; s++) src_reset_left[s] = 0;
    acc_reset_left = 0;
    default_rates();
    clear_coverage();
    clear_observed();
    model_reset();

    // Block reset at start, asserted apart from any clock edge
    #1;
    rst_n      = 1'b0;
    reset_left = 3;
    running    = 1'b1;
    tick(4);

    // Random traffic from the reset state
    run_random(random_cycles);
    require(CovInsert);
    require(CovEqualKey);
    require(CovInsertAhead);
    require(CovBackToBack);
    require(CovReloadDue);
    require(CovCancelRemoved);
    require(CovKillHead);
    require(CovKillSweep);
    require(CovDropGrace);
    require(CovWithdraw);
    finish_phase("random traffic");

    // Slow accelerator and far keys: full queues
    default_rates();
    submit_rate = 70;
    cancel_rate = 10;
    ready_rate  = 5;
    far_rate    = 20;
    run_random(random_cycles);
    require(CovFull);
    require(CovFullRefused);
    require(CovBehindWaiting);
    require(CovDropGrace);
    finish_phase("slow accelerator");

    // Kills and cancels around the head
    default_rates();
    submit_rate  = 35;
    cancel_rate  = 60;
    ready_rate   = 30;
    src_reset_pm = 60;
    acc_reset_pm = 20;
    run_random(random_cycles);
    require(CovSweepBlocked);
    require(CovCancelHead);
    require(CovCancelNew);
    require(CovCancelLoad);
    require(CovCancelOffered);
    require(CovKillOffered);
    require(CovInsertKilled);
    finish_phase("kills and cancels");

    // Time steps, faults and block resets
    default_rates();
    jump_pm        = 30;
    fault_pm       = 8;
    block_reset_pm = 2;
    src_reset_pm   = 40;
    run_random(random_cycles);
    require(CovStepDue);
    require(CovFaultFlush);
    require(CovFaultOffered);
    require(CovFaultKilled);
    require(CovFaultInsert);
    require(CovWindowEdge);
    require(CovBlockReset);
    finish_phase("time steps and faults");

    // Every event at once
    default_rates();
    submit_rate    = 60;
    cancel_rate    = 40;
    ready_rate     = 40;
    far_rate       = 10;
    src_reset_pm   = 40;
    acc_reset_pm   = 20;
    jump_pm        = 20;
    fault_pm       = 5;
    block_reset_pm = 1;
    grace_pm       = 30;
    run_random(random_cycles);
    require(CovSweepBlocked);
    require(CovFaultFlush);
    require(CovDropGrace);
    finish_phase("every event at once");

    // Directed cases
    case_order();
    require(CovEqualKey);
    require(CovInsertAhead);
    require(CovBackToBack);
    finish_phase("equal keys and back-to-back starts");
    case_wrap();
    require(CovWrapKey);
    require(CovReloadDue);
    finish_phase("keys across the 2^31 wrap");
    case_window();
    require(CovLeadRefused);
    require(CovWindowRefused);
    require(CovWindowEdge);
    require(CovDueClause);
    finish_phase("lead limits and the 2^30 window");
    case_busy();
    require(CovBehindWaiting);
    finish_phase("new keys behind a waiting head");
    case_reload();
    require(CovReloadDue);
    finish_phase("keys made due by a frame reload");
    case_early();
    require(CovEarlyDue);
    require(CovOfferConflict);
    finish_phase("keys due before insertion");
    case_drop();
    require(CovDropGrace0);
    require(CovDropGrace);
    require(CovDropInReset);
    finish_phase("drops");
    case_kill();
    require(CovKillHead);
    require(CovKillOffered);
    require(CovLoadBlocked);
    require(CovInsertKilled);
    if (NumSrc > 1 && Jobs >= 4) begin
      require(CovKillSweep);
      require(CovSweepBlocked);
      require(CovCancelKilled);
      require(CovCancelGone);
    end
    finish_phase("kills");
    case_cancel();
    require(CovCancelRemoved);
    require(CovCancelHead);
    require(CovCancelNew);
    require(CovCancelLoad);
    require(CovCancelOffered);
    require(CovCancelDrop);
    require(CovCancelFault);
    finish_phase("cancels");
    case_fault();
    require(CovFaultOffered);
    require(CovFaultInsert);
    require(CovFaultStart);
    finish_phase("fault flush");
    case_withdraw();
    require(CovWithdraw);
    finish_phase("accelerator reset withdrawal");
    case_full();
    require(CovFull);
    require(CovFullRefused);
    finish_phase("full queue");
    if (LongWait) begin
      case_saturation();
      require(CovLateSaturated);
      require(CovWaitSaturated);
      finish_phase("wait and lateness saturation");
    end

    running = 1'b0;
    done_o  = 1'b1;
  end

endmodule
