// ============================================================================
// sau_dispatch_coverage.svh
// Functional coverage of the job dispatcher
// ============================================================================
typedef class sau_dsp_env;

// ============================================================================
// Sample kinds
// ============================================================================
typedef enum int {
  DSP_RSP_SUBMIT_OK,
  DSP_RSP_CANCEL_OK,
  DSP_RSP_BAD_OP,
  DSP_RSP_RANGE_ACC,
  DSP_RSP_RANGE_HSF,
  DSP_RSP_RANGE_SYM,
  DSP_RSP_RANGE_TABLE,
  DSP_RSP_DISABLED,
  DSP_RSP_LATE_LEAD,
  DSP_RSP_LATE_WINDOW,
  DSP_RSP_FULL,
  DSP_RSP_NOT_QUEUED,
  DSP_RSP_BAD_HANDLE
} sau_dsp_rsp_kind_e;

typedef enum int {
  DSP_END_DONE,
  DSP_END_JOB_ERROR,
  DSP_END_DROPPED,
  DSP_END_ACC_RESET,
  DSP_END_TIME_FAULT,
  DSP_END_CANCELED,
  DSP_END_KILLED
} sau_dsp_end_kind_e;

typedef enum int {
  DSP_MEET_CANCEL_LOAD,
  DSP_MEET_CANCEL_DROP,
  DSP_MEET_CANCEL_FAULT,
  DSP_MEET_CANCEL_KILLED,
  DSP_MEET_SOURCE_RESET_OFFER,
  DSP_MEET_ACC_RESET_DONE,
  DSP_MEET_FAULT_START,
  DSP_MEET_SUBMITS_IN_A_ROW
} sau_dsp_meet_kind_e;

typedef enum int {
  DSP_KEY_EQUAL_QUEUED,
  DSP_KEY_EQUAL_BACK_TO_BACK,
  DSP_KEY_ACROSS_FRAME,
  DSP_KEY_DUE_EQUAL,
  DSP_KEY_DUE_RELOAD_VALUE,
  DSP_KEY_DUE_SKIPPED,
  DSP_KEY_DUE_STEPPED,
  DSP_KEY_DUE_BEFORE_INSERT
} sau_dsp_key_kind_e;

typedef enum int {
  DSP_POOL_JOB_SLOTS,
  DSP_POOL_QUEUE,
  DSP_POOL_ALL_SLOTS,
  DSP_POOL_RSP_FIFO,
  DSP_POOL_EVENT_FIFO,
  DSP_POOL_LOST
} sau_dsp_pool_kind_e;

typedef enum int {
  DSP_RESET_BLOCK,
  DSP_RESET_SOURCE,
  DSP_RESET_ACC
} sau_dsp_reset_kind_e;

typedef enum int {
  DSP_STATE_NONE,
  DSP_STATE_QUEUED,
  DSP_STATE_OFFERED,
  DSP_STATE_RUNNING,
  DSP_STATE_PENDING
} sau_dsp_state_e;

typedef enum int {
  DSP_HELD_NO,
  DSP_HELD_YES,
  DSP_HELD_UNKNOWN
} sau_dsp_held_e;

// ============================================================================
// Collector
// ============================================================================
class sau_dsp_coverage;

  // Request from its transfer, with the registers its decode reads
  typedef struct {
    longint                taken;
    sau_dispatch_req_t     req;
    logic [HsfCyclesW-1:0] hsf_cycles;
    logic [HsfW-1:0]       hsf_count;
    logic [SymCountW-1:0]  sym_count;
    logic [SymStartW-1:0]  sym_start;
  } flight_t;

  // Cancel, from its execute cycle to its outcome
  typedef struct {
    sau_dispatch_handle_t handle;
    longint               execute;
    bit                   killed;
    sau_dsp_held_e        held;
    bit                   fault;
    bit                   fault_before;
    bit                   first_drop;
    bit                   loaded;
    bit                   load_seen;
  } cancel_t;

  sau_dsp_env                        env;
  sau_dsp_shared                     sh;

  // Last cycle
  bit                                last_rst_n;
  dispatch_in_t                      last_in;
  dispatch_out_t                     last_out;
  dispatch_out_t                     now_out;
  logic                 [NumSrc-1:0] last_src_reset;
  logic                 [NumAcc-1:0] last_acc_reset;

  // Requests, cancels and watched jobs
  flight_t                           flight[longint];
  longint                            decode_at        [     $];
  cancel_t                           cancels[longint];
  longint                            cancel_exec[int];
  sau_dispatch_handle_t              kill_watch       [     $];
  sau_dsp_meet_kind_e                end_wait[int];

  // Time faults, GRACE writes, accepted submits and starts per accelerator
  longint                            last_fault                 = NoCycle;
  longint                            grace_write      [NumAcc];
  longint                            last_submit      [NumAcc];
  longint                            last_start       [NumAcc];
  logic                 [  KeyW-1:0] last_start_key   [NumAcc];

  // ==========================================================================
  // Covergroups
  // ==========================================================================
  covergroup dsp_status_cg with function sample (sau_dispatch_status_e status);
    option.per_instance = 1;
    status_cp: coverpoint status {
      bins ok = {ST_OK};
      bins bad_op = {ST_BAD_OP};
      bins range = {ST_RANGE};
      bins disabled = {ST_DISABLED};
      bins late = {ST_LATE};
      bins full = {ST_FULL};
      bins not_queued = {ST_NOT_QUEUED};
      bins bad_handle = {ST_BAD_HANDLE};
      bins dropped = {ST_DROPPED};
      bins accel_reset = {ST_ACCEL_RESET};
      bins time_fault = {ST_TIME_FAULT};
      bins job_error = {ST_JOB_ERROR};
    }
  endgroup

  covergroup dsp_response_cg with function sample (sau_dsp_rsp_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins submit_ok = {DSP_RSP_SUBMIT_OK};
      bins cancel_ok = {DSP_RSP_CANCEL_OK};
      bins bad_op = {DSP_RSP_BAD_OP};
      bins range_acc = {DSP_RSP_RANGE_ACC};
      bins range_hsf = {DSP_RSP_RANGE_HSF};
      bins range_sym = {DSP_RSP_RANGE_SYM};
      bins range_table = {DSP_RSP_RANGE_TABLE};
      bins disabled = {DSP_RSP_DISABLED};
      bins late_lead = {DSP_RSP_LATE_LEAD};
      bins late_window = {DSP_RSP_LATE_WINDOW};
      bins full = {DSP_RSP_FULL};
      bins not_queued = {DSP_RSP_NOT_QUEUED};
      bins bad_handle = {DSP_RSP_BAD_HANDLE};
    }
  endgroup

  covergroup dsp_end_cg with function sample (sau_dsp_end_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins done = {DSP_END_DONE};
      bins job_error = {DSP_END_JOB_ERROR};
      bins dropped = {DSP_END_DROPPED};
      bins accel_reset = {DSP_END_ACC_RESET};
      bins time_fault = {DSP_END_TIME_FAULT};
      bins canceled = {DSP_END_CANCELED};
      bins killed = {DSP_END_KILLED};
    }
  endgroup

  covergroup dsp_meet_cg with function sample (sau_dsp_meet_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins cancel_load = {DSP_MEET_CANCEL_LOAD};
      bins cancel_drop = {DSP_MEET_CANCEL_DROP};
      bins cancel_fault = {DSP_MEET_CANCEL_FAULT};
      bins cancel_killed = {DSP_MEET_CANCEL_KILLED};
      bins source_reset_offer = {DSP_MEET_SOURCE_RESET_OFFER};
      bins acc_reset_done = {DSP_MEET_ACC_RESET_DONE};
      bins fault_start = {DSP_MEET_FAULT_START};
      bins submits_in_a_row = {DSP_MEET_SUBMITS_IN_A_ROW};
    }
  endgroup

  covergroup dsp_key_cg with function sample (sau_dsp_key_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins equal_queued = {DSP_KEY_EQUAL_QUEUED};
      bins equal_back_to_back = {DSP_KEY_EQUAL_BACK_TO_BACK};
      bins across_frame = {DSP_KEY_ACROSS_FRAME};
      bins due_equal = {DSP_KEY_DUE_EQUAL};
      bins due_reload_value = {DSP_KEY_DUE_RELOAD_VALUE};
      bins due_skipped = {DSP_KEY_DUE_SKIPPED};
      bins due_stepped = {DSP_KEY_DUE_STEPPED};
      bins due_before_insert = {DSP_KEY_DUE_BEFORE_INSERT};
    }
  endgroup

  covergroup dsp_pool_cg with function sample (sau_dsp_pool_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins job_slots = {DSP_POOL_JOB_SLOTS};
      bins queue = {DSP_POOL_QUEUE};
      bins all_slots = {DSP_POOL_ALL_SLOTS};
      bins rsp_fifo = {DSP_POOL_RSP_FIFO};
      bins event_fifo = {DSP_POOL_EVENT_FIFO};
      bins lost = {DSP_POOL_LOST};
    }
  endgroup

  covergroup dsp_reset_cg with function sample (sau_dsp_reset_kind_e kind, sau_dsp_state_e state);
    option.per_instance = 1;
    reset_cp: coverpoint kind {
      bins block = {DSP_RESET_BLOCK};
      bins source = {DSP_RESET_SOURCE};
      bins accelerator = {DSP_RESET_ACC};
    }
    state_cp: coverpoint state {
      bins queued = {DSP_STATE_QUEUED};
      bins offered = {DSP_STATE_OFFERED};
      bins running = {DSP_STATE_RUNNING};
      bins pending = {DSP_STATE_PENDING};
    }
    reset_state: cross reset_cp, state_cp;
  endgroup

  function new(sau_dsp_env env);
    this.env        = env;
    this.sh         = env.sh;
    dsp_status_cg   = new();
    dsp_response_cg = new();
    dsp_end_cg      = new();
    dsp_meet_cg     = new();
    dsp_key_cg      = new();
    dsp_pool_cg     = new();
    dsp_reset_cg    = new();
    foreach (grace_write[a]) begin
      grace_write[a] = NoCycle;
      last_submit[a] = NoCycle;
      last_start[a]  = NoCycle;
    end
  endfunction

  // ==========================================================================
  // One cycle
  // ==========================================================================
  // Called before the scoreboard steps the model, so the model's observers
  // give the state at the start of the cycle, and before the agents take
  // the cycle's transfers.
  function void sample (longint cycle, bit rst_n, dispatch_in_t in, dispatch_out_t out);
    sau_dispatch_model model = sh.sb.model;
    bit                fault;

    if (!rst_n) begin
      if (last_rst_n) block_reset(cycle);
      forget();
      last_rst_n = 0;
      return;
    end

    now_out = out;
    fault   = fault_in(cycle);

    // Outcomes of the last cycle
    foreach (kill_watch[i]) begin
      if (model.job_killed(kill_watch[i])) dsp_end_cg.sample(DSP_END_KILLED);
    end
    kill_watch.delete();
    while (decode_at.size() > 0 && decode_at[0] < cycle) begin
      longint taken = decode_at.pop_front();
      if (flight.exists(taken)) flight[taken] = with_registers(flight[taken]);
    end
    foreach (cancels[t]) begin
      cancel_t record = cancels[t];
      int      a = record.handle.acc;
      if (record.execute != cycle - 1 || a >= NumAcc) continue;
      record.load_seen = !env.acc_reset[a];
      record.loaded = out.start_valid[a] === 1'b1 && out.start[a].handle === record.handle;
      cancels[t] = record;
    end

    // Resets starting in this cycle
    if (cycle != sh.r_cycle) begin
      for (int s = 0; s < NumSrc; s++) begin
        if (env.src_reset[s] && !last_src_reset[s]) source_reset(cycle, s, out);
        if (env.src_reset[s]) begin
          foreach (env.sources[s].live[i]) begin
            if (env.sources[s].live[i].start_cycle == NoCycle)
              kill_watch.push_back(env.sources[s].live[i].handle);
          end
        end
      end
      for (int a = 0; a < NumAcc; a++) begin
        if (env.acc_reset[a] && !last_acc_reset[a]) acc_reset(cycle, a);
      end
    end

    // Requests and cancels in execution
    if (in.req_valid === 1'b1 && out.req_ready === 1'b1) take(cycle, in.req);
    execute_cancels(cycle, fault);

    // Offers, starts and dones
    for (int a = 0; a < NumAcc; a++) accelerator(cycle, a, fault, in, out);

    // Response channel
    if (out.rsp_valid === 1'b1 && in.rsp_ready === 1'b1) transfer(cycle, out.rsp);

    // Pools
    pools(cycle, out);

    // GRACE writes take effect at the end of their access cycle
    if (in.psel === 1'b1 && in.penable === 1'b1 && in.pwrite === 1'b1) begin
      for (int a = 0; a < NumAcc; a++)
      if (in.paddr == RegGrace + 12'(4 * a)) grace_write[a] = cycle;
    end

    // Requests that were never answered
    if (cycle % 4096 == 0) begin
      longint stale[$];
      foreach (flight[t]) if (t < cycle - 65536) stale.push_back(t);
      foreach (cancels[t]) if (t < cycle - 65536) stale.push_back(t);
      foreach (stale[i]) begin
        flight.delete(stale[i]);
        cancels.delete(stale[i]);
      end
    end

    if (fault) last_fault = cycle;
    last_rst_n     = 1;
    last_in        = in;
    last_out       = out;
    last_src_reset = env.src_reset;
    last_acc_reset = env.acc_reset;
  endfunction

  // ==========================================================================
  // Time
  // ==========================================================================
  function bit fault_in(longint cycle);
    logic [TimeW-1:0] earlier;
    logic [TimeW-1:0] last;
    if (sh.r_cycle == NoCycle || cycle < sh.r_cycle + 2) return 0;
    earlier = sh.time_of(cycle - 2);
    last = sh.time_of(cycle - 1);
    return last < earlier || last - earlier >= WindowSpan;
  endfunction

  // Due cycle of a live job in the testbench's count; the model counts
  // cycles from R
  function longint due_of(sau_dispatch_handle_t handle);
    longint due = sh.sb.model.due_cycle(handle);
    if (due < 0) return NoCycle;
    return due + sh.r_cycle;
  endfunction

  // How the job became due in cycle due, sampled once per job
  function void due_kind(sau_dsp_job job, longint due);
    logic [TimeW-1:0] now;
    logic [TimeW-1:0] earlier;
    bit               reload;
    if (due < 1) return;
    now    = sh.time_of(due);
    earlier = sh.time_of(due - 1);
    reload = now[CycleW-1:0] == '0 && now[TimeW-1:CycleW] == earlier[TimeW-1:CycleW] + 1'b1;
    if (key_of(now) == job.key) begin
      if (now[CycleW-1:0] == '0) dsp_key_cg.sample(DSP_KEY_DUE_RELOAD_VALUE);
      else dsp_key_cg.sample(DSP_KEY_DUE_EQUAL);
    end else if (reload) begin
      dsp_key_cg.sample(DSP_KEY_DUE_SKIPPED);
    end else begin
      dsp_key_cg.sample(DSP_KEY_DUE_STEPPED);
    end
    if (due <= job.take_cycle + 3) dsp_key_cg.sample(DSP_KEY_DUE_BEFORE_INSERT);
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================
  function void take(longint cycle, sau_dispatch_req_t req);
    flight_t entry;
    entry.taken = cycle;
    entry.req   = req;
    if (env.src_reset[req.source]) return;
    flight[cycle] = entry;
    decode_at.push_back(cycle);
    if (req.op == JOB_CANCEL) cancel_exec[int'(req.word[HandleW-1:0])] = cycle + 4;
  endfunction

  // Registers at the start of t + 1, as the decode reads them
  function flight_t with_registers(flight_t entry);
    sau_dispatch_model       model = sh.sb.model;
    sau_dispatch_sym_start_t symbol;
    symbol           = entry.req.start;
    entry.hsf_cycles = HsfCyclesW'(model.peek_register(RegHsfCycles));
    entry.hsf_count  = HsfW'(model.peek_register(RegHsfCount));
    entry.sym_count  = SymCountW'(model.peek_register(RegSymCount));
    entry.sym_start  = '0;
    if (symbol.sym < NumSym)
      entry.sym_start = SymStartW'(model.peek_register(RegSymStart + 12'(4 * symbol.sym)));
    return entry;
  endfunction

  // A cancel in its execute cycle t + 4. The kill mark is read for any
  // handle, the rest only for a job the testbench knows.
  function void execute_cancels(longint cycle, bit fault);
    sau_dispatch_model model = sh.sb.model;
    longint            taken = cycle - 4;
    cancel_t           record;
    sau_dsp_job        job;
    int                a;
    longint            due;
    longint            grace;

    if (!flight.exists(taken) || flight[taken].req.op != JOB_CANCEL) return;
    record.handle       = flight[taken].req.word[HandleW-1:0];
    a                   = record.handle.acc;
    due                 = due_of(record.handle);
    record.execute      = cycle;
    record.killed       = model.job_killed(record.handle);
    record.held         = DSP_HELD_UNKNOWN;
    record.fault        = fault;
    record.fault_before = 1;
    record.first_drop   = 0;
    record.loaded       = 0;
    record.load_seen    = 0;
    if (a < NumAcc && sh.jobs.exists(int'(record.handle))) begin
      job = sh.jobs[int'(record.handle)];
      grace = longint'(model.peek_register(RegGrace + 12'(4 * a)));
      record.held = held(cycle, a, record.handle, due, env.acc_reset[a]);
      record.fault_before = last_fault >= job.take_cycle + 4;
      record.first_drop   = job.drop_late && due >= 0 && cycle - due == grace + 2 &&
                            grace_write[a] < due;
    end
    cancels[taken] = record;
  endfunction

  // ==========================================================================
  // Accelerators
  // ==========================================================================
  function void accelerator(longint cycle, int a, bit fault, dispatch_in_t in, dispatch_out_t out);
    sau_dispatch_model    model = sh.sb.model;
    sau_dispatch_handle_t handle = out.start[a].handle;
    bit                   offered = out.start_valid[a] === 1'b1;
    int                   key = int'(handle);

    // First cycle of an offer
    if (offered && !(last_out.start_valid[a] === 1'b1 && last_out.start[a].handle === handle)) begin
      if (sh.jobs.exists(key)) due_kind(sh.jobs[key], due_of(handle));
    end

    // Start handshake
    if (offered && in.start_ready[a] === 1'b1) begin
      if (fault) dsp_meet_cg.sample(DSP_MEET_FAULT_START);
      if (sh.jobs.exists(key)) begin
        if (last_start[a] == cycle - 1 && last_start_key[a] == sh.jobs[key].key)
          dsp_key_cg.sample(DSP_KEY_EQUAL_BACK_TO_BACK);
        last_start[a]     = cycle;
        last_start_key[a] = sh.jobs[key].key;
      end else begin
        last_start[a] = NoCycle;
      end
    end

    // Done in a reset cycle of a running job
    if (env.acc_reset[a] && in.done_valid[a] === 1'b1 && model.job_running(in.done[a].handle))
      dsp_meet_cg.sample(DSP_MEET_ACC_RESET_DONE);
  endfunction

  // Whether the offer register of an accelerator holds a job at the start of
  // a cycle. In a cycle in which the accelerator's offer is not visible, an
  // offer loaded at the end of the cycle before cannot be seen, so a job due
  // by then is of unknown state.
  function sau_dsp_held_e held(longint cycle, int a, sau_dispatch_handle_t handle, longint due,
                               bit hidden);
    bit shown_last = last_out.start_valid[a] === 1'b1 && last_out.start[a].handle === handle;
    if (!hidden) begin
      if (now_out.start_valid[a] === 1'b1 && now_out.start[a].handle === handle)
        return DSP_HELD_YES;
      return DSP_HELD_NO;
    end
    if (last_acc_reset[a]) return DSP_HELD_NO;
    if (shown_last) return (last_in.start_ready[a] === 1'b1) ? DSP_HELD_NO : DSP_HELD_YES;
    if (due >= 0 && due <= cycle - 2) return DSP_HELD_UNKNOWN;
    return DSP_HELD_NO;
  endfunction

  // No time fault and no cancel of the job executed since its insertion
  function bit undisturbed(longint cycle, sau_dsp_job job);
    longint insert = job.take_cycle + 4;
    int     key = int'(job.handle);
    if (last_fault >= insert) return 0;
    if (cancel_exec.exists(key) && cancel_exec[key] >= insert && cancel_exec[key] < cycle) return 0;
    return 1;
  endfunction

  // ==========================================================================
  // Response channel
  // ==========================================================================
  function void transfer(longint cycle, sau_dispatch_rsp_t rsp);
    sau_dispatch_status_e status = sau_dispatch_status_e'(rsp.status);
    dsp_status_cg.sample(status);
    if (rsp.kind == RSP_END) begin
      end_message(rsp, status);
      return;
    end
    if (rsp.source < NumSrc && env.sources[rsp.source].outstanding.size() > 0) begin
      response(cycle, env.sources[rsp.source].outstanding[0], rsp, status);
    end
  endfunction

  function void end_message(sau_dispatch_rsp_t rsp, sau_dispatch_status_e status);
    int key = int'(rsp.handle);
    case (status)
      ST_OK:          dsp_end_cg.sample(DSP_END_DONE);
      ST_JOB_ERROR:   dsp_end_cg.sample(DSP_END_JOB_ERROR);
      ST_DROPPED:     dsp_end_cg.sample(DSP_END_DROPPED);
      ST_ACCEL_RESET: dsp_end_cg.sample(DSP_END_ACC_RESET);
      ST_TIME_FAULT:  dsp_end_cg.sample(DSP_END_TIME_FAULT);
      default:        ;
    endcase
    if (status == ST_DROPPED && sh.jobs.exists(key)) due_kind(sh.jobs[key], due_of(rsp.handle));
    if (end_wait.exists(key)) begin
      if (end_wait[key] == DSP_MEET_CANCEL_DROP && status == ST_DROPPED)
        dsp_meet_cg.sample(DSP_MEET_CANCEL_DROP);
      if (end_wait[key] == DSP_MEET_CANCEL_FAULT && status == ST_TIME_FAULT)
        dsp_meet_cg.sample(DSP_MEET_CANCEL_FAULT);
      end_wait.delete(key);
    end
  endfunction

  function void response(longint cycle, sau_dsp_item item, sau_dispatch_rsp_t rsp,
                         sau_dispatch_status_e status);
    flight_t entry;
    bit      known = flight.exists(item.take_cycle);
    if (known) entry = flight[item.take_cycle];
    flight.delete(item.take_cycle);

    case (status)
      ST_OK: begin
        if (item.req.op == JOB_CANCEL) begin
          dsp_response_cg.sample(DSP_RSP_CANCEL_OK);
          dsp_end_cg.sample(DSP_END_CANCELED);
        end else begin
          dsp_response_cg.sample(DSP_RSP_SUBMIT_OK);
          accepted(item, rsp);
        end
      end
      ST_BAD_OP:     dsp_response_cg.sample(DSP_RSP_BAD_OP);
      ST_DISABLED:   dsp_response_cg.sample(DSP_RSP_DISABLED);
      ST_FULL: begin
        dsp_response_cg.sample(DSP_RSP_FULL);
        dsp_pool_cg.sample(DSP_POOL_JOB_SLOTS);
      end
      ST_BAD_HANDLE: dsp_response_cg.sample(DSP_RSP_BAD_HANDLE);
      ST_NOT_QUEUED: begin
        dsp_response_cg.sample(DSP_RSP_NOT_QUEUED);
        cancel_outcome(item);
      end
      ST_RANGE:      if (known) range_cause(entry);
      ST_LATE:       if (known) late_cause(entry);
      default:       ;
    endcase
    cancels.delete(item.take_cycle);
  endfunction

  function void range_cause(flight_t entry);
    sau_dispatch_sym_start_t symbol = entry.req.start;
    if (entry.req.acc >= NumAcc) dsp_response_cg.sample(DSP_RSP_RANGE_ACC);
    else if (symbol.hsf >= entry.hsf_count) dsp_response_cg.sample(DSP_RSP_RANGE_HSF);
    else if (symbol.sym >= entry.sym_count) dsp_response_cg.sample(DSP_RSP_RANGE_SYM);
    else if (symbol.sym >= NumSym) dsp_response_cg.sample(DSP_RSP_RANGE_TABLE);
  endfunction

  // The lead against T(t + 2), with the key converted as the decode does
  function void late_cause(flight_t entry);
    sau_dispatch_sym_start_t            symbol = entry.req.start;
    logic                    [KeyW-1:0] key = abs_key(entry.req.start);
    longint unsigned                    lead;
    if (entry.req.form == FORM_SYMBOL) begin
      longint unsigned cycle_value = longint'(symbol.hsf) * longint'(entry.hsf_cycles) +
          longint'(entry.sym_start) + longint'(symbol.offset);
      key = {symbol.frame, CycleW'(cycle_value)};
    end
    lead = key_distance(key_of(sh.time_of(entry.taken + 2)), key);
    if (lead < MinLead) dsp_response_cg.sample(DSP_RSP_LATE_LEAD);
    else if (lead >= WindowSpan) dsp_response_cg.sample(DSP_RSP_LATE_WINDOW);
  endfunction

  function void accepted(sau_dsp_item item, sau_dispatch_rsp_t rsp);
    int unsigned             a = rsp.handle.acc;
    logic        [ KeyW-1:0] key = key_of(rsp.data);
    logic        [TimeW-1:0] base = sh.time_of(item.take_cycle + 2);
    if (rsp.data[TimeW-1:CycleW] != base[TimeW-1:CycleW]) dsp_key_cg.sample(DSP_KEY_ACROSS_FRAME);
    if (last_submit[a] == item.take_cycle - 1) dsp_meet_cg.sample(DSP_MEET_SUBMITS_IN_A_ROW);
    last_submit[a] = item.take_cycle;
    foreach (sh.jobs[k]) begin
      sau_dsp_job job = sh.jobs[k];
      if (job.acc == a && job.key == key && job.start_cycle == NoCycle && !job.ended &&
          !job.canceled && undisturbed(
              item.take_cycle + 4, job
          )) begin
        dsp_key_cg.sample(DSP_KEY_EQUAL_QUEUED);
        break;
      end
    end
  endfunction

  // A cancel answered ST_NOT_QUEUED, from the record of its execute cycle
  function void cancel_outcome(sau_dsp_item item);
    cancel_t record;
    if (!cancels.exists(item.take_cycle)) return;
    record = cancels[item.take_cycle];
    if (record.killed) begin
      dsp_meet_cg.sample(DSP_MEET_CANCEL_KILLED);
      return;
    end
    if (record.held != DSP_HELD_NO) return;
    if (record.load_seen && record.loaded) begin
      dsp_meet_cg.sample(DSP_MEET_CANCEL_LOAD);
      return;
    end
    if (record.fault && !record.fault_before) end_wait[int'(record.handle)] = DSP_MEET_CANCEL_FAULT;
    else if (!record.fault && record.first_drop)
      end_wait[int'(record.handle)] = DSP_MEET_CANCEL_DROP;
  endfunction

  // ==========================================================================
  // Pools
  // ==========================================================================
  function void pools(longint cycle, dispatch_out_t out);
    sau_dispatch_model model = sh.sb.model;
    int unsigned       live = 0;
    for (int a = 0; a < NumAcc; a++) begin
      if (model.queue_level(a) == NumJobs) dsp_pool_cg.sample(DSP_POOL_QUEUE);
      live += model.live_slots(a);
    end
    if (live == NumSlots) dsp_pool_cg.sample(DSP_POOL_ALL_SLOTS);
    if (cycle != sh.r_cycle && out.req_ready !== 1'b1) dsp_pool_cg.sample(DSP_POOL_RSP_FIFO);
    if (model.event_level() == EventDepth) dsp_pool_cg.sample(DSP_POOL_EVENT_FIFO);
    if (model.peek_register(RegLost) != 0) dsp_pool_cg.sample(DSP_POOL_LOST);
  endfunction

  // ==========================================================================
  // Resets
  // ==========================================================================
  // State of a known job at the start of a cycle, from the ports and the
  // model's observers. A state that cannot be told is not sampled.
  function sau_dsp_state_e state_of(longint cycle, sau_dsp_job job, bit hidden);
    sau_dispatch_model model = sh.sb.model;
    longint            due = due_of(job.handle);
    sau_dsp_held_e     offer = held(cycle, job.acc, job.handle, due, hidden);
    longint            grace;

    if (model.job_running(job.handle)) return DSP_STATE_RUNNING;
    if (offer == DSP_HELD_YES) return DSP_STATE_OFFERED;
    if (job.done_cycle != NoCycle && !job.ended && due >= 0) return DSP_STATE_PENDING;
    if (offer != DSP_HELD_NO || job.start_cycle != NoCycle || job.canceled) return DSP_STATE_NONE;
    if (model.job_killed(job.handle) || !undisturbed(cycle, job)) return DSP_STATE_NONE;
    grace = longint'(model.peek_register(RegGrace + 12'(4 * job.acc)));
    if (due >= 0 && job.drop_late && (cycle - due > grace + 1 || grace_write[job.acc] >= due))
      return DSP_STATE_NONE;
    return DSP_STATE_QUEUED;
  endfunction

  function void sample_states(longint cycle, sau_dsp_reset_kind_e kind, sau_dsp_job jobs[$]);
    foreach (jobs[i]) begin
      bit             hidden = kind != DSP_RESET_SOURCE || env.acc_reset[jobs[i].acc];
      sau_dsp_state_e state = state_of(cycle, jobs[i], hidden);
      if (state != DSP_STATE_NONE) dsp_reset_cg.sample(kind, state);
    end
  endfunction

  function void block_reset(longint cycle);
    sau_dsp_job jobs[$];
    foreach (sh.jobs[k]) jobs.push_back(sh.jobs[k]);
    sample_states(cycle, DSP_RESET_BLOCK, jobs);
  endfunction

  function void source_reset(longint cycle, int s, dispatch_out_t out);
    sample_states(cycle, DSP_RESET_SOURCE, env.sources[s].live);
    for (int a = 0; a < NumAcc; a++) begin
      int key = int'(out.start[a].handle);
      if (out.start_valid[a] === 1'b1 && sh.jobs.exists(key) && sh.jobs[key].source == s)
        dsp_meet_cg.sample(DSP_MEET_SOURCE_RESET_OFFER);
    end
  endfunction

  function void acc_reset(longint cycle, int a);
    sau_dsp_job jobs[$];
    foreach (sh.jobs[k]) if (sh.jobs[k].acc == a) jobs.push_back(sh.jobs[k]);
    sample_states(cycle, DSP_RESET_ACC, jobs);
  endfunction

  // The block reset clears the design and the testbench's records
  function void forget();
    flight.delete();
    decode_at.delete();
    cancels.delete();
    cancel_exec.delete();
    kill_watch.delete();
    end_wait.delete();
    last_fault = NoCycle;
    foreach (grace_write[a]) begin
      grace_write[a] = NoCycle;
      last_submit[a] = NoCycle;
      last_start[a]  = NoCycle;
    end
    last_src_reset = '1;
    last_acc_reset = '1;
  endfunction

endclass
