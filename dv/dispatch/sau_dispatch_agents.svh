// ============================================================================
// sau_dispatch_agents.svh
// Job dispatcher testbench agents
// ============================================================================

// ============================================================================
// Time source
// ============================================================================
// Drives time_i: one count a cycle, a reload to the next frame after the
// frame's last cycle, and steps that a test schedules for a given cycle.
class sau_dsp_time;

  logic            [TimeW-1:0] now;
  longint unsigned             frame_cycles    = 4000;
  longint                      step_cycle      = NoCycle;
  logic            [TimeW-1:0] step_value;
  longint unsigned             forward_steps;
  longint unsigned             backward_steps;
  longint unsigned             reloads;

  function logic [TimeW-1:0] advance(logic [TimeW-1:0] value, longint unsigned count);
    longint unsigned frame;
    longint unsigned cycle;
    frame = longint'(value[TimeW-1:CycleW]);
    cycle = longint'(value[CycleW-1:0]);
    if (count == 0) return value;
    if (cycle >= frame_cycles - 1) begin
      frame++;
      cycle = 0;
      count--;
    end
    cycle += count;
    frame += cycle / frame_cycles;
    cycle = cycle % frame_cycles;
    return {frame[FrameW-1:0], cycle[CycleW-1:0]};
  endfunction

  function void plan(longint next_cycle);
    logic [TimeW-1:0] normal;
    normal = advance(now, 1);
    if (next_cycle == step_cycle) begin
      if (step_value < now) backward_steps++;
      else forward_steps++;
      now        = step_value;
      step_cycle = NoCycle;
    end else begin
      if (normal[CycleW-1:0] == '0) reloads++;
      now = normal;
    end
  endfunction

  function void step_at(longint cycle, logic [TimeW-1:0] value);
    step_cycle = cycle;
    step_value = value;
  endfunction

  // Time of a future cycle with no step in between; planned is the cycle
  // whose time is in now
  function logic [TimeW-1:0] predict(longint cycle, longint planned);
    if (cycle <= planned) return now;
    return advance(now, longint'(cycle - planned));
  endfunction

endclass

// ============================================================================
// Shared state
// ============================================================================
class sau_dsp_shared;

  sau_dsp_knobs                   knobs;
  sau_dsp_time                    tm;
  sau_dsp_scoreboard              sb;

  longint                         cycle                       = NoCycle;
  longint                         r_cycle                     = NoCycle;
  logic              [ TimeW-1:0] times             [     $];

  // Register values as written by completed APB writes
  logic              [NumAcc-1:0] acc_enable;
  int unsigned                    hsf_cycles;
  int unsigned                    hsf_count;
  int unsigned                    sym_count;
  int unsigned                    sym_table         [NumSym];
  int unsigned                    grace             [NumAcc];
  int unsigned                    late_limit        [NumAcc];

  // Accepted jobs by handle, killed jobs, and ends seen before their accept
  sau_dsp_job                     jobs[int];
  sau_dsp_job                     killed[int];
  sau_dispatch_rsp_t              early_end[int];
  longint                         early_cancel[int];
  longint unsigned                unknown_ok        [NumSrc];

  // Statistics
  longint unsigned                rsp_status        [    16];
  longint unsigned                end_status        [    16];
  longint unsigned                starts;
  longint unsigned                dones;

  function new();
    knobs = new();
    tm    = new();
    clear_registers();
  endfunction

  function void clear_registers();
    acc_enable = '0;
    hsf_cycles = 225000;
    hsf_count  = 20;
    sym_count  = 14;
    foreach (sym_table[s]) sym_table[s] = 0;
    foreach (grace[a]) grace[a] = 0;
    foreach (late_limit[a]) late_limit[a] = 0;
  endfunction

  function void clear_jobs();
    jobs.delete();
    killed.delete();
    early_end.delete();
    early_cancel.delete();
    foreach (unknown_ok[s]) unknown_ok[s] = 0;
  endfunction

  function void note_write(logic [11:0] addr, logic [31:0] data);
    if (addr == RegAccEnable) acc_enable = data[NumAcc-1:0];
    if (addr == RegHsfCycles) hsf_cycles = data[HsfCyclesW-1:0];
    if (addr == RegHsfCount) hsf_count = data[HsfW-1:0];
    if (addr == RegSymCount) sym_count = data[SymCountW-1:0];
    for (int a = 0; a < NumAcc; a++) begin
      if (addr == RegGrace + 12'(4 * a)) grace[a] = data[LimitW-1:0];
      if (addr == RegLateLimit + 12'(4 * a)) late_limit[a] = data[LimitW-1:0];
    end
    if (addr >= RegSymStart && addr < RegSymStart + 12'(4 * NumSym)) begin
      sym_table[(addr-RegSymStart)>>2] = data[SymStartW-1:0];
    end
  endfunction

  function logic [TimeW-1:0] time_of(longint cycle);
    if (cycle < 0 || cycle >= times.size()) return '0;
    return times[cycle];
  endfunction

  // Predicted time of a cycle not yet driven
  function logic [TimeW-1:0] time_ahead(longint at);
    if (at <= cycle) return time_of(at);
    return tm.predict(at, cycle + 1);
  endfunction

  // Cycle of a symbol-form start within its frame
  function longint unsigned symbol_cycle(int unsigned hsf, int unsigned sym, int unsigned offset);
    return longint'(hsf) * hsf_cycles + sym_table[sym] + offset;
  endfunction

endclass

// ============================================================================
// Source
// ============================================================================
// Program of one source: directed requests from the tests and, when enabled,
// constrained-random ones. The channel master presents one request at a
// time, and each source's responses come back in the order of its transfers.
class sau_dsp_source;

  int unsigned          id;
  sau_dsp_shared        sh;
  sau_dsp_item          directed        [$];
  sau_dsp_item          outstanding     [$];
  sau_dsp_job           live            [$];
  sau_dispatch_handle_t stale           [$];
  bit                   random_on;
  bit                   far_off;
  int unsigned          next_tag;
  longint unsigned      taken_count;
  longint unsigned      answered_count;
  longint unsigned      discarded_count;

  function new(int unsigned id, sau_dsp_shared sh);
    this.id = id;
    this.sh = sh;
  endfunction

  function bit idle();
    return directed.size() == 0 && outstanding.size() == 0;
  endfunction

  function void clear();
    foreach (outstanding[i]) outstanding[i].discarded = 1;
    outstanding.delete();
    live.delete();
    stale.delete();
  endfunction

  function logic [TagW-1:0] new_tag();
    next_tag = (next_tag + 1) % NumTags;
    return TagW'(next_tag);
  endfunction

  // ==========================================================================
  // Channel
  // ==========================================================================
  function sau_dsp_item next_item(longint next_cycle, bit random_pass);
    sau_dsp_item item;
    if (!random_pass) begin
      if (directed.size() == 0 || directed[0].not_before > next_cycle) return null;
      item = directed.pop_front();
      item.req.source = SrcW'(id);
      return item;
    end
    if (!random_on || outstanding.size() >= sh.knobs.max_outstanding) return null;
    if ($urandom_range(99) < sh.knobs.gap_pct) return null;
    item = make_random(next_cycle);
    item.req.source = SrcW'(id);
    item.req.tag    = new_tag();
    return item;
  endfunction

  function void taken(sau_dsp_item item, longint cycle, bit in_reset);
    item.taken      = 1;
    item.take_cycle = cycle;
    taken_count++;
    if (in_reset) begin
      item.discarded = 1;
      discarded_count++;
    end else begin
      outstanding.push_back(item);
    end
  endfunction

  // A response of this source was taken from the channel
  function void response(sau_dispatch_rsp_t rsp, longint cycle);
    sau_dsp_item item;
    if (outstanding.size() == 0) begin
      sh.sb.fail($sformatf(
                 "cycle %0d: response %s with no request of source %0d outstanding",
                 cycle,
                 sau_dsp_scoreboard::rsp_image(
                     rsp
                 ),
                 id
                 ));
      return;
    end
    item = outstanding.pop_front();
    if (rsp.tag !== item.req.tag) begin
      sh.sb.fail($sformatf(
                 "cycle %0d: response %s does not answer the oldest request of source %0d (%s)",
                 cycle,
                 sau_dsp_scoreboard::rsp_image(
                     rsp
                 ),
                 id,
                 item.image()
                 ));
    end
    item.rsp       = rsp;
    item.rsp_cycle = cycle;
    item.answered  = 1;
    answered_count++;
    sh.rsp_status[rsp.status]++;
    if (item.req.op == JOB_SUBMIT && rsp.status == ST_OK) accepted(item, cycle);
    if (item.req.op == JOB_CANCEL && rsp.status == ST_OK) canceled(item, cycle);
  endfunction

  function void accepted(sau_dsp_item item, longint cycle);
    sau_dsp_job job = new();
    int         key;
    job.handle     = item.rsp.handle;
    job.source     = id;
    job.tag        = item.req.tag;
    job.acc        = item.req.acc;
    job.start_time = item.rsp.data;
    job.key        = key_of(item.rsp.data);
    job.word       = item.req.word;
    job.drop_late  = item.req.drop_late;
    job.take_cycle = item.take_cycle;
    item.job       = job;
    key            = int'(job.handle);
    sh.killed.delete(key);
    live.push_back(job);
    sh.jobs[key] = job;
    if (sh.early_end.exists(key)) begin
      end_seen(job, sh.early_end[key], cycle);
      sh.early_end.delete(key);
    end
    if (sh.early_cancel.exists(key)) begin
      job.canceled = 1;
      forget(job);
      sh.early_cancel.delete(key);
    end
  endfunction

  function void canceled(sau_dsp_item item, longint cycle);
    int         key;
    sau_dsp_job job;
    key = int'(item.req.word[HandleW-1:0]);
    if (!sh.jobs.exists(key)) begin
      sh.early_cancel[key] = cycle;
      return;
    end
    job = sh.jobs[key];
    if (job.source != id) begin
      sh.sb.fail($sformatf(
                 "cycle %0d: source %0d canceled %s of another source", cycle, id, job.image()));
    end
    if (job.start_cycle != NoCycle || job.ended) begin
      sh.sb.fail($sformatf(
                 "cycle %0d: cancel answered ST_OK for %s, which had already started or ended",
                 cycle,
                 job.image()
                 ));
    end
    job.canceled  = 1;
    job.end_cycle = cycle;
    forget(job);
  endfunction

  function void end_seen(sau_dsp_job job, sau_dispatch_rsp_t rsp, longint cycle);
    job.ended      = 1;
    job.end_cycle  = cycle;
    job.end_status = rsp.status;
    job.lateness   = rsp.data[EndLateLsb+:LateW];
    job.code       = rsp.data[EndCodeLsb+:CodeW];
    forget(job);
  endfunction

  function void forget(sau_dsp_job job);
    foreach (live[i]) begin
      if (live[i] == job) begin
        live.delete(i);
        break;
      end
    end
    stale.push_back(job.handle);
    if (stale.size() > 16) void'(stale.pop_front());
    if (sh.jobs.exists(int'(job.handle)) && sh.jobs[int'(job.handle)] == job) begin
      sh.jobs.delete(int'(job.handle));
    end
  endfunction

  // Source reset in this cycle: responses not presented are discarded, and
  // queued jobs that hold no presented offer are killed
  function void source_reset(longint cycle, bit rsp_presented, logic [MaxAcc-1:0] start_valid,
                             sau_dispatch_start_t start[MaxAcc]);
    sau_dsp_item keep[$];
    sau_dsp_job jobs_now[$];
    foreach (outstanding[i]) begin
      if (i == 0 && rsp_presented) begin
        keep.push_back(outstanding[i]);
      end else begin
        outstanding[i].discarded = 1;
        discarded_count++;
        if (outstanding[i].req.op == JOB_SUBMIT) sh.unknown_ok[id]++;
      end
    end
    outstanding = keep;

    jobs_now = live;
    foreach (jobs_now[i]) begin
      sau_dsp_job job = jobs_now[i];
      // Running and presented jobs go on, but their end messages can be
      // discarded by this reset or a later one
      job.reset_seen = 1;
      if (job.start_cycle != NoCycle) continue;
      if (start_valid[job.acc] === 1'b1 && start[job.acc].handle === job.handle) continue;
      job.gone = 1;
      forget(job);
      sh.killed[int'(job.handle)] = job;
    end
  endfunction

  // ==========================================================================
  // Random requests
  // ==========================================================================
  function sau_dsp_item make_random(longint next_cycle);
    int unsigned pick = $urandom_range(99);
    if (pick < sh.knobs.submit_pct) return make_random_submit(next_cycle);
    if (pick < sh.knobs.submit_pct + sh.knobs.cancel_pct) return make_random_cancel();
    begin
      sau_dsp_item item = new();
      item.req.op    = sau_dispatch_op_e'($urandom_range(7, 2));
      item.req.acc   = ReqAccW'($urandom_range(7));
      item.req.start = {$urandom(), $urandom()};
      item.req.word  = {$urandom(), $urandom()};
      return item;
    end
  endfunction

  function int unsigned random_acc();
    int unsigned acc;
    for (int i = 0; i < 8; i++) begin
      acc = $urandom_range(NumAcc - 1);
      if (sh.knobs.acc_mask[acc]) return acc;
    end
    for (int a = 0; a < NumAcc; a++) if (sh.knobs.acc_mask[a]) return a;
    return 0;
  endfunction

  function sau_dsp_item make_random_submit(longint next_cycle);
    sau_dsp_item                 item = new();
    logic            [TimeW-1:0] base;
    longint unsigned             lead;
    logic            [ KeyW-1:0] key;
    int unsigned                 pick;

    item.req.acc       = ReqAccW'(random_acc());
    item.req.drop_late = $urandom_range(99) < sh.knobs.drop_pct;
    item.req.word      = {$urandom(), $urandom()};
    if ($urandom_range(99) < sh.knobs.bad_acc_pct)
      item.req.acc = ReqAccW'($urandom_range(7, NumAcc));

    base = sh.time_ahead(next_cycle + 2);

    // Symbol form, from the current half-subframe to three after it
    if ($urandom_range(
            99
        ) < sh.knobs.symbol_pct && sh.hsf_count > 0 && sh.sym_count > 0 && sh.hsf_cycles > 0) begin
      longint unsigned frame = base[TimeW-1:CycleW];
      int unsigned     hsf = int'(longint'(base[CycleW-1:0]) / sh.hsf_cycles) + $urandom_range(3);
      int unsigned     sym = $urandom_range(sh.sym_count - 1);
      int unsigned     offset = $urandom_range(40);
      if (hsf >= sh.hsf_count) begin
        hsf -= sh.hsf_count;
        frame++;
      end
      if ($urandom_range(99) < sh.knobs.bad_symbol_pct) begin
        if ($urandom_range(1)) hsf = $urandom_range(31, sh.hsf_count);
        else sym = $urandom_range(31, sh.sym_count);
      end
      item.req.form  = FORM_SYMBOL;
      item.req.start = sym_start(FrameLoW'(frame), hsf, sym, offset);
      return item;
    end

    // Absolute form: the lead counted in key space or in frames
    pick = $urandom_range(99);
    if (pick < sh.knobs.late_pct) begin
      lead = $urandom_range(MinLead - 1);
      key  = key_of(base) + KeyW'(lead) - KeyW'($urandom_range(1) * $urandom_range(2000));
    end else if (pick < sh.knobs.late_pct + sh.knobs.window_pct && !far_off) begin
      lead = WindowSpan - 8 + $urandom_range(15);
      key  = key_of(base) + KeyW'(lead);
    end else begin
      lead = $urandom_range(sh.knobs.lead_max, sh.knobs.lead_min);
      if ($urandom_range(1)) key = key_of(base) + KeyW'(lead);
      else key = key_of(sh.tm.advance(base, lead));
    end
    item.req.form  = FORM_ABSOLUTE;
    item.req.start = abs_start(key, 3'($urandom()));
    return item;
  endfunction

  function sau_dsp_item make_random_cancel();
    sau_dsp_item          item = new(JOB_CANCEL);
    sau_dispatch_handle_t handle;
    int unsigned          pick = $urandom_range(99);
    int                   keys                      [$];

    handle = 15'($urandom());
    if (pick < sh.knobs.stale_pct) begin
      if (stale.size() > 0) handle = stale[$urandom_range(stale.size()-1)];
    end else if (pick < sh.knobs.stale_pct + sh.knobs.foreign_pct) begin
      foreach (sh.jobs[k]) keys.push_back(k);
      if (keys.size() > 0) handle = HandleW'(keys[$urandom_range(keys.size()-1)]);
    end else if (pick >= sh.knobs.stale_pct + sh.knobs.foreign_pct + sh.knobs.junk_pct) begin
      if (live.size() > 0) handle = live[$urandom_range(live.size()-1)].handle;
    end
    item.req.word  = {$urandom(), 17'($urandom()), handle};
    item.req.acc   = ReqAccW'($urandom());
    item.req.start = {$urandom(), $urandom()};
    return item;
  endfunction

endclass

// ============================================================================
// Channel master
// ============================================================================
// Presents one request at a time and holds it until the transfer. Sources
// with a directed request due go first, in round-robin order.
class sau_dsp_master;

  sau_dsp_shared     sh;
  sau_dsp_source     sources     [NumSrc];
  sau_dsp_item       current;
  int unsigned       next_source;
  logic              drive_valid;
  sau_dispatch_req_t drive_req;
  longint unsigned   transfers;
  longint unsigned   stalls;
  longint            transfer_log[     $];

  function new(sau_dsp_shared sh);
    this.sh = sh;
  endfunction

  function void observe(longint cycle, dispatch_in_t in, dispatch_out_t out,
                        logic [NumSrc-1:0] src_reset);
    if (in.req_valid !== 1'b1) return;
    if (out.req_ready !== 1'b1) begin
      stalls++;
      return;
    end
    transfers++;
    transfer_log.push_back(cycle);
    if (current == null) return;
    sources[current.req.source].taken(current, cycle, src_reset[current.req.source]);
    current = null;
  endfunction

  function void clear();
    if (current != null) current.discarded = 1;
    current = null;
  endfunction

  function void plan(longint next_cycle, bit next_rst_n);
    drive_valid = 1'b0;
    if (next_rst_n && current == null) begin
      for (int pass = 0; pass < 2 && current == null; pass++) begin
        for (int i = 0; i < NumSrc; i++) begin
          int unsigned s = (next_source + i) % NumSrc;
          current = sources[s].next_item(next_cycle, pass == 1);
          if (current != null) begin
            next_source = (s + 1) % NumSrc;
            break;
          end
        end
      end
    end
    if (next_rst_n && current != null) begin
      drive_valid = 1'b1;
      drive_req   = current.req;
    end else begin
      drive_req = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
  endfunction

  function bit idle();
    if (current != null) return 0;
    foreach (sources[s]) if (!sources[s].idle()) return 0;
    return 1;
  endfunction

endclass

// ============================================================================
// Accelerator
// ============================================================================
typedef enum int {
  READY_RANDOM,
  READY_HIGH,
  READY_LOW
} sau_dsp_ready_e;

typedef struct {
  sau_dispatch_handle_t handle;
  longint               done_at;
} sau_dsp_run_t;

typedef struct {
  longint               at;
  sau_dispatch_handle_t handle;
  logic [CodeW-1:0]     code;
} sau_dsp_done_t;

// One accelerator: takes offers, runs several jobs at once and ends each
// with a done after its run length.
class sau_dsp_acc;

  int unsigned          id;
  sau_dsp_shared        sh;
  sau_dsp_ready_e       ready_mode            = READY_RANDOM;
  bit                   auto_done             = 1;
  int                   run_length            = -1;
  int                   done_code             = -1;
  sau_dsp_run_t         running          [$];
  sau_dsp_done_t        injected         [$];
  sau_dispatch_handle_t finished         [$];

  logic                 drive_ready;
  logic                 drive_done_valid;
  sau_dispatch_done_t   drive_done;

  // Offer presented in the last cycle
  bit                   offer_valid;
  sau_dispatch_handle_t offer_handle;

  // Start log for the tests
  longint               start_log        [$];
  sau_dispatch_handle_t start_handles    [$];

  longint unsigned      offers;
  longint unsigned      starts;
  longint unsigned      dones;
  longint unsigned      strays;

  function new(int unsigned id, sau_dsp_shared sh);
    this.id = id;
    this.sh = sh;
  endfunction

  function void clear();
    running.delete();
    offer_valid = 0;
  endfunction

  function bit is_running(sau_dispatch_handle_t handle);
    foreach (running[i]) if (running[i].handle == handle) return 1;
    return 0;
  endfunction

  function void observe(longint cycle, dispatch_in_t in, dispatch_out_t out, bit in_reset);
    sau_dsp_job job;

    // Jobs running in a reset cycle end there
    if (in_reset) running.delete();

    if (out.start_valid[id] === 1'b1) begin
      sau_dispatch_handle_t handle = out.start[id].handle;
      if (!offer_valid || handle != offer_handle) begin
        offers++;
        if (sh.jobs.exists(int'(handle))) begin
          job = sh.jobs[int'(handle)];
          if (job.offer_cycle == NoCycle) job.offer_cycle = cycle;
        end
      end
      offer_valid  = 1;
      offer_handle = handle;
      if (in.start_ready[id] === 1'b1) begin
        sau_dsp_run_t run;
        int unsigned  length;
        length = run_length >= 0 ? run_length : $urandom_range(sh.knobs.run_max, sh.knobs.run_min);
        if (length == 0) length = 1;
        run.handle  = handle;
        run.done_at = cycle + length;
        running.push_back(run);
        starts++;
        sh.starts++;
        start_log.push_back(cycle);
        start_handles.push_back(handle);
        if (sh.jobs.exists(int'(handle))) sh.jobs[int'(handle)].start_cycle = cycle;
        offer_valid = 0;
      end
    end else begin
      offer_valid = 0;
    end

    if (in.done_valid[id] === 1'b1 && !in_reset) begin
      if (sh.jobs.exists(int'(in.done[id].handle))) begin
        job = sh.jobs[int'(in.done[id].handle)];
        if (job.start_cycle != NoCycle && job.start_cycle < cycle && job.done_cycle == NoCycle) begin
          job.done_cycle = cycle;
        end
      end
    end
  endfunction

  function void plan(longint next_cycle, bit next_in_reset);
    int pick = -1;

    // Ready
    case (ready_mode)
      READY_HIGH: drive_ready = 1'b1;
      READY_LOW:  drive_ready = 1'b0;
      default: begin
        drive_ready = $urandom_range(99) < sh.knobs.ready_pct;
        if (running.size() >= sh.knobs.max_running) drive_ready = 1'b0;
      end
    endcase

    // Done: an injected one, else the first finished run, else a stray
    drive_done_valid = 1'b0;
    drive_done       = {$urandom(), $urandom()};
    foreach (injected[i]) begin
      if (injected[i].at == next_cycle) begin
        drive_done_valid  = 1'b1;
        drive_done.handle = injected[i].handle;
        drive_done.code   = injected[i].code;
        injected.delete(i);
        return;
      end
    end
    if (next_in_reset || !auto_done) return;

    foreach (running[i]) begin
      if (running[i].done_at <= next_cycle && (pick < 0 || running[i].done_at < running[pick].done_at)) begin
        pick = i;
      end
    end
    if (pick >= 0) begin
      drive_done_valid  = 1'b1;
      drive_done.handle = running[pick].handle;
      if (done_code >= 0) drive_done.code = CodeW'(done_code);
      else if ($urandom_range(99) < sh.knobs.error_code_pct)
        drive_done.code = CodeW'($urandom_range(255, 1));
      else drive_done.code = '0;
      finished.push_back(running[pick].handle);
      if (finished.size() > 8) void'(finished.pop_front());
      running.delete(pick);
      dones++;
      sh.dones++;
      return;
    end

    if (sh.knobs.stray_permille > 0 && $urandom_range(999) < sh.knobs.stray_permille) begin
      sau_dispatch_handle_t handle = 15'($urandom());
      if (finished.size() > 0 && $urandom_range(1))
        handle = finished[$urandom_range(finished.size()-1)];
      if (is_running(handle)) return;
      drive_done_valid  = 1'b1;
      drive_done.handle = handle;
      drive_done.code   = CodeW'($urandom());
      strays++;
    end
  endfunction

  function void inject_done(longint at, sau_dispatch_handle_t handle, logic [CodeW-1:0] code);
    sau_dsp_done_t done;
    done.at     = at;
    done.handle = handle;
    done.code   = code;
    injected.push_back(done);
  endfunction

endclass

// ============================================================================
// APB driver
// ============================================================================
// Setup and access phases of one transfer at a time; idle cycles carry
// random address and data with psel low.
class sau_dsp_apb;

  sau_dsp_shared          sh;
  sau_dsp_apb_item        requests     [$];
  sau_dsp_apb_item        current;
  bit                     in_access;
  bit                     random_on         = 1;
  longint unsigned        transfers;
  longint unsigned        random_reads;

  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic            [11:0] paddr;
  logic            [31:0] pwdata;
  logic            [ 3:0] pstrb;

  function new(sau_dsp_shared sh);
    this.sh = sh;
  endfunction

  function bit idle();
    return current == null && requests.size() == 0;
  endfunction

  function void clear();
    if (current != null) begin
      current.aborted = 1;
      current.done    = 1;
    end
    current   = null;
    in_access = 0;
  endfunction

  function void observe(longint cycle, dispatch_in_t in, dispatch_out_t out);
    if (current == null || !in_access) return;
    if (in.psel !== 1'b1 || in.penable !== 1'b1 || out.pready !== 1'b1) return;
    current.rdata        = out.prdata;
    current.slverr       = out.pslverr === 1'b1;
    current.access_cycle = cycle;
    current.done         = 1;
    if (current.write && !current.slverr) sh.note_write(current.addr, current.wdata);
    transfers++;
    current   = null;
    in_access = 0;
  endfunction

  function logic [11:0] random_address();
    int unsigned pick = $urandom_range(99);
    if (pick < 10) return RegEventData;
    if (pick < 20) return RegEventInfo;
    if (pick < 45) return RegQueueLevel + 12'(4 * $urandom_range(NumAcc - 1));
    if (pick < 65)
      return RegSubmitted + 12'(CounterStride * $urandom_range(
          NumAcc - 1
      )) + 12'(4 * $urandom_range(
          4
      ));
    if (pick < 85) return 12'(4 * $urandom_range(15));
    if (pick < 92) return RegSymStart + 12'(4 * $urandom_range(NumSym - 1));
    if (pick < 95) return 12'($urandom());
    return 12'($urandom()) & 12'hffc;
  endfunction

  function void plan(longint next_cycle, bit next_rst_n);
    if (!next_rst_n) clear();

    // Access phase follows the setup phase, and waits for pready
    if (current != null) begin
      in_access = 1;
      psel      = 1'b1;
      penable   = 1'b1;
      return;
    end

    if (next_rst_n && requests.size() > 0 && requests[0].not_before <= next_cycle) begin
      current = requests.pop_front();
    end else if (next_rst_n && random_on && $urandom_range(999) < sh.knobs.apb_read_permille) begin
      current = new(0, random_address());
      random_reads++;
    end

    if (current != null) begin
      in_access = 0;
      psel      = 1'b1;
      penable   = 1'b0;
      pwrite    = current.write;
      paddr     = current.addr;
      pwdata    = current.write ? current.wdata : 32'($urandom());
      pstrb     = current.write ? 4'($urandom_range(15)) : 4'h0;
      if (current.write && $urandom_range(1)) pstrb = 4'hf;
      return;
    end

    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'($urandom());
    paddr   = 12'($urandom());
    pwdata  = 32'($urandom());
    pstrb   = 4'($urandom());
  endfunction

endclass

// ============================================================================
// Response channel ready
// ============================================================================
class sau_dsp_rsp_ready;

  sau_dsp_shared   sh;
  sau_dsp_ready_e  mode         = READY_RANDOM;
  logic            drive_ready;
  longint unsigned low_cycles;

  function new(sau_dsp_shared sh);
    this.sh = sh;
  endfunction

  function void plan();
    case (mode)
      READY_HIGH: drive_ready = 1'b1;
      READY_LOW:  drive_ready = 1'b0;
      default:    drive_ready = $urandom_range(99) < sh.knobs.rsp_ready_pct;
    endcase
    if (!drive_ready) low_cycles++;
  endfunction

endclass

// ============================================================================
// Resets
// ============================================================================
typedef enum int {
  RESET_BLOCK,
  RESET_SOURCE,
  RESET_ACC
} sau_dsp_reset_e;

typedef struct {
  sau_dsp_reset_e kind;
  int unsigned    index;
  longint         first;
  int unsigned    length;
} sau_dsp_reset_t;

// Reset inputs. A window of a given length starts at a given cycle; random
// source and accelerator resets follow the knobs.
class sau_dsp_resets;

  sau_dsp_shared                sh;
  sau_dsp_reset_t               schedule      [     $];
  int unsigned                  block_left;
  int unsigned                  src_left      [NumSrc];
  int unsigned                  acc_left      [NumAcc];

  logic                         rst_n;
  logic            [MaxSrc-1:0] src_rst_n;
  logic            [MaxAcc-1:0] acc_rst_n;

  longint unsigned              block_resets;
  longint unsigned              source_resets;
  longint unsigned              acc_resets;

  function new(sau_dsp_shared sh);
    this.sh = sh;
  endfunction

  function void add(sau_dsp_reset_e kind, int unsigned index, longint first, int unsigned length);
    sau_dsp_reset_t entry;
    entry.kind   = kind;
    entry.index  = index;
    entry.first  = first;
    entry.length = length;
    schedule.push_back(entry);
  endfunction

  function void plan(longint next_cycle);
    for (int i = schedule.size() - 1; i >= 0; i--) begin
      if (schedule[i].first != next_cycle) continue;
      case (schedule[i].kind)
        RESET_BLOCK: begin
          block_left = schedule[i].length;
          block_resets++;
        end
        RESET_SOURCE: begin
          src_left[schedule[i].index] = schedule[i].length;
          source_resets++;
        end
        default: begin
          acc_left[schedule[i].index] = schedule[i].length;
          acc_resets++;
        end
      endcase
      schedule.delete(i);
    end

    if (sh.knobs.src_reset_rate > 0 && $urandom_range(99999) < sh.knobs.src_reset_rate) begin
      int unsigned s = $urandom_range(NumSrc - 1);
      if (src_left[s] == 0) begin
        src_left[s] = $urandom_range(sh.knobs.reset_max, sh.knobs.reset_min);
        source_resets++;
      end
    end
    if (sh.knobs.acc_reset_rate > 0 && $urandom_range(99999) < sh.knobs.acc_reset_rate) begin
      int unsigned a = $urandom_range(NumAcc - 1);
      if (acc_left[a] == 0) begin
        acc_left[a] = $urandom_range(sh.knobs.reset_max, sh.knobs.reset_min);
        acc_resets++;
      end
    end

    rst_n = block_left == 0;
    if (block_left > 0) block_left--;
    for (int s = 0; s < MaxSrc; s++) begin
      src_rst_n[s] = 1'b1;
      if (s < NumSrc && src_left[s] > 0) begin
        src_rst_n[s] = 1'b0;
        src_left[s]--;
      end
    end
    for (int a = 0; a < MaxAcc; a++) begin
      acc_rst_n[a] = 1'b1;
      if (a < NumAcc && acc_left[a] > 0) begin
        acc_rst_n[a] = 1'b0;
        acc_left[a]--;
      end
    end
  endfunction

endclass
