// ============================================================================
// sau_dispatch_model_pkg.sv
// Cycle-predicting reference model of the job dispatcher
// ============================================================================
package sau_dispatch_model_pkg;

  import sau_dispatch_pkg::*;
  import sau_dispatch_tb_types_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegConfig = 'h004;
  localparam int unsigned RegAccEnable = 'h008;
  localparam int unsigned RegHsfCycles = 'h00c;
  localparam int unsigned RegHsfCount = 'h010;
  localparam int unsigned RegSymCount = 'h014;
  localparam int unsigned RegIrqEnable = 'h020;
  localparam int unsigned RegIrqStatus = 'h024;
  localparam int unsigned RegFaultStatus = 'h028;
  localparam int unsigned RegEventLevel = 'h030;
  localparam int unsigned RegEventInfo = 'h034;
  localparam int unsigned RegEventData = 'h038;
  localparam int unsigned RegLost = 'h03c;
  localparam int unsigned RegGrace = 'h040;
  localparam int unsigned RegLateLimit = 'h050;
  localparam int unsigned RegQueueLevel = 'h060;
  localparam int unsigned RegCounters = 'h100;
  localparam int unsigned RegSymStart = 'h200;

  localparam int unsigned CounterStride = 'h20;
  localparam int unsigned CntSubmitted = 0;
  localparam int unsigned CntStarted = 1;
  localparam int unsigned CntLate = 2;
  localparam int unsigned CntDropped = 3;
  localparam int unsigned CntReset = 4;
  localparam int unsigned CounterCount = 5;

  // Reset values
  localparam logic [31:0] IdValue = 32'h5344_0100;
  localparam logic [17:0] HsfCyclesReset = 18'd225_000;
  localparam logic [4:0] HsfCountReset = 5'd20;
  localparam logic [5:0] SymCountReset = 6'd14;

  // Time
  localparam longint unsigned KeySpan = 64'd1 << KeyW;
  localparam longint unsigned Window = 64'd1 << WindowBit;
  localparam longint unsigned CycleSpan = 64'd1 << CycleW;
  localparam longint LateMax = 65_535;
  localparam int unsigned FaultFirst = 2;

  // Requests in flight between the transfer and the execute cycle
  localparam int unsigned PipeDepth = 4;

  // ==========================================================================
  // Model records
  // ==========================================================================
  typedef enum bit [2:0] {
    JOB_FREE      = 3'd0,
    JOB_ALLOCATED = 3'd1,
    JOB_QUEUED    = 3'd2,
    JOB_OFFERED   = 3'd3,
    JOB_RUNNING   = 3'd4,
    JOB_ENDED     = 3'd5
  } job_state_e;

  // One job slot and the job that holds it. The state is JOB_ENDED from a
  // job's end until its message leaves; silent ends free the slot at once.
  typedef struct {
    job_state_e           state;
    longint unsigned      serial;
    bit [GenW-1:0]        gen;
    int unsigned          source;
    bit [TagW-1:0]        tag;
    bit [KeyW-1:0]        key;
    longint               accepted;
    longint               due;
    bit                   drop_late;
    bit [WordW-1:0]       word;
    bit                   killed;
    longint               started;
    bit [LateW-1:0]       lateness;
    longint               ended;
    sau_dispatch_status_e end_status;
    bit [CodeW-1:0]       end_code;
  } job_t;

  // Request from its channel transfer to its execute cycle
  typedef struct {
    longint               taken;
    sau_dispatch_req_t    req;
    bit                   voided;
    bit                   cancel;
    sau_dispatch_status_e status;
    bit [KeyW-1:0]        key;
    bit [TimeW-1:0]       start_time;
    int                   slot;
    longint unsigned      serial;
  } request_t;

  // Response FIFO entry
  typedef struct {
    sau_dispatch_rsp_t rsp;
    int unsigned       source;
    bit                discarded;
  } response_t;

  // Event, as the event FIFO holds it
  typedef struct {
    sau_dispatch_event_e  kind;
    bit                   backward;
    bit [AccW-1:0]        acc;
    bit [SrcW-1:0]        source;
    sau_dispatch_handle_t handle;
    bit [31:0]            data;
  } event_t;

  typedef enum bit [1:0] {
    LEAVE_NONE  = 2'd0,
    LEAVE_START = 2'd1,
    LEAVE_DROP  = 2'd2,
    LEAVE_KILL  = 2'd3
  } leave_e;

  // ==========================================================================
  // Model
  // ==========================================================================
  // step() models one cycle with rst_ni high: it returns the outputs of the
  // cycle from the state at its start and the cycle's APB inputs, then
  // applies every change made at the edge that ends it. Observers read the
  // state at the start of the cycle that the next step() models.
  class sau_dispatch_model;

    // ========================================================================
    // Build figures
    // ========================================================================
    protected int unsigned                            src_count;
    protected int unsigned                            acc_count;
    protected int unsigned                            job_count;
    protected int unsigned                            slot_total;
    protected int unsigned                            sym_entries;
    protected int unsigned                            rsp_depth;
    protected int unsigned                            event_depth;
    protected longint unsigned                        min_lead;

    // ========================================================================
    // State
    // ========================================================================
    // Cycle count and registered inputs
    protected longint                                 now;
    protected bit                 [        TimeW-1:0] time_last;
    protected bit                 [        TimeW-1:0] time_before;
    protected bit                 [       MaxSrc-1:0] src_rst_n_q;
    protected bit                 [       MaxAcc-1:0] acc_rst_n_q;
    protected bit                                     src_rst       [MaxSrc];
    protected bit                                     acc_rst       [MaxAcc];

    // Job slots, queues and offers
    protected job_t                                   jobs          [    ];
    protected bit                 [         GenW-1:0] next_gen      [    ];
    protected int unsigned                            alloc_ptr     [MaxAcc];
    protected int                                     order         [MaxAcc] [           $];
    protected int                                     offer         [MaxAcc];
    protected longint unsigned                        serial_next;

    // Request stages t to t + 4
    protected request_t                               pipe          [     $];

    // Response channel
    protected response_t                              rsp_fifo      [     $];
    protected int                                     msg_slot;
    protected int unsigned                            msg_next;
    protected sau_dispatch_kind_e                     rsp_kind;
    protected sau_dispatch_kind_e                     last_taken;

    // Monitor
    protected event_t                                 event_fifo    [     $];
    protected event_t                                 events_seen   [     $];
    protected bit                 [       CountW-1:0] counters      [MaxAcc] [CounterCount];
    protected int unsigned                            counts_seen   [MaxAcc] [CounterCount];
    protected bit                                     fault_seen;
    protected bit                                     backward_seen;
    protected bit                 [             31:0] lost;
    protected bit                 [NumEventKinds-1:0] irq_status;
    protected bit                 [              2:0] fault_status;

    // Registers
    protected bit                 [       MaxAcc-1:0] acc_enable;
    protected bit                 [   HsfCyclesW-1:0] hsf_cycles;
    protected bit                 [         HsfW-1:0] hsf_count;
    protected bit                 [    SymCountW-1:0] sym_count;
    protected bit                 [NumEventKinds-1:0] irq_enable;
    protected bit                 [       LimitW-1:0] grace         [MaxAcc];
    protected bit                 [       LimitW-1:0] late_limit    [MaxAcc];
    protected bit                 [    SymStartW-1:0] sym_start     [    ];

    // ========================================================================
    // Construction and reset
    // ========================================================================
    function new(sau_dispatch_cfg_t cfg);
      src_count   = cfg.num_src;
      acc_count   = cfg.num_acc;
      job_count   = cfg.jobs_per_acc;
      slot_total  = cfg.num_acc * cfg.jobs_per_acc;
      sym_entries = cfg.sym_entries;
      rsp_depth   = cfg.rsp_fifo_depth;
      event_depth = cfg.event_fifo_depth;
      min_lead    = longint'(cfg.min_lead);
      if (src_count > MaxSrc || acc_count > MaxAcc || job_count > (1 << SlotW))
        $fatal(1, "dispatch model: configuration beyond the port widths");
      jobs      = new[slot_total];
      next_gen  = new[slot_total];
      sym_start = new[sym_entries];
      reset();
    endfunction

    // rst_ni low: every state and register back to its reset value
    function void reset();
      now         = 0;
      time_last   = '0;
      time_before = '0;
      src_rst_n_q = '0;
      acc_rst_n_q = '0;

      foreach (jobs[g]) begin
        jobs[g]       = empty_job();
        jobs[g].state = JOB_FREE;
        next_gen[g]   = '0;
      end
      foreach (order[a]) begin
        order[a].delete();
        offer[a]     = -1;
        alloc_ptr[a] = 0;
      end
      serial_next = 1;
      pipe.delete();

      rsp_fifo.delete();
      msg_slot   = -1;
      msg_next   = 0;
      rsp_kind   = RSP_REQ;
      last_taken = RSP_END;

      event_fifo.delete();
      events_seen.delete();
      foreach (counters[a, k]) begin
        counters[a][k]    = '0;
        counts_seen[a][k] = 0;
      end
      fault_seen    = 1'b0;
      backward_seen = 1'b0;
      lost          = '0;
      irq_status    = '0;
      fault_status  = '0;

      acc_enable    = '0;
      hsf_cycles    = HsfCyclesReset;
      hsf_count     = HsfCountReset;
      sym_count     = SymCountReset;
      irq_enable    = '0;
      foreach (grace[a]) begin
        grace[a]      = '0;
        late_limit[a] = '0;
      end
      foreach (sym_start[s]) sym_start[s] = '0;
    endfunction

    // ========================================================================
    // Observers
    // ========================================================================
    // Cycles since the reset ended: the number of the cycle that the next
    // step() models, R being cycle 0
    function longint unsigned cycle();
      return longint'(now);
    endfunction

    // Jobs in the queue of an accelerator, offered and killed ones included
    function int unsigned queue_level(int unsigned acc);
      if (acc >= acc_count) return 0;
      return order[acc].size();
    endfunction

    // Live job slots of an accelerator
    function int unsigned live_slots(int unsigned acc);
      int unsigned count = 0;
      if (acc >= acc_count) return 0;
      for (int unsigned s = 0; s < job_count; s++)
      if (jobs[acc*job_count+s].state != JOB_FREE) count++;
      return count;
    endfunction

    // Register value as a read would return it, without popping the event FIFO
    function logic [31:0] peek_register(logic [ApbAddrW-1:0] addr);
      bit mapped;
      bit writable;
      return read_register(addr, mapped, writable);
    endfunction

    // Events in the event FIFO
    function int unsigned event_level();
      return event_fifo.size();
    endfunction

    // Due cycle of the live job that a handle names; -1 before it is due or
    // when the handle names no live job
    function longint due_cycle(sau_dispatch_handle_t handle);
      int g = slot_of(handle);
      if (g < 0) return -1;
      return jobs[g].due;
    endfunction

    // The live job that a handle names is queued and marked killed
    function bit job_killed(sau_dispatch_handle_t handle);
      int g = slot_of(handle);
      if (g < 0) return 1'b0;
      return jobs[g].killed;
    endfunction

    // The live job that a handle names is running
    function bit job_running(sau_dispatch_handle_t handle);
      int g = slot_of(handle);
      if (g < 0) return 1'b0;
      return jobs[g].state == JOB_RUNNING;
    endfunction

    // Time base of the cycle before the next one, as the block has registered it
    function logic [TimeW-1:0] time_seen();
      return time_last;
    endfunction

    // ========================================================================
    // One cycle
    // ========================================================================
    function void step(input dispatch_in_t in, output dispatch_out_t out);
      bit                              fault;
      bit                              backward;
      bit                              apb_access;
      bit                              apb_read;
      bit                              apb_write;
      bit                              mapped;
      bit                              writable;
      bit          [             31:0] read_value;
      bit                              rsp_present;
      bit                              req_take;
      bit                              rsp_take;
      bit                              start_take      [MaxAcc];
      int                              offer_start     [MaxAcc];
      leave_e                          leave           [MaxAcc];
      int                              load            [MaxAcc];
      int                              sweep           [MaxAcc];
      int                              cancel_acc;
      bit                              cancel_ok;
      int                              exec_index;
      request_t                        exec;
      bit                              rsp_write;
      response_t                       rsp_new;
      event_t                          ev_reset        [MaxAcc] [           $];
      event_t                          ev_stray        [MaxAcc] [           $];
      event_t                          ev_drop         [MaxAcc] [           $];
      event_t                          ev_late         [MaxAcc] [           $];
      event_t                          ev_fault        [     $];
      int unsigned                     counts          [MaxAcc] [CounterCount];
      bit                              msg_start_empty;
      bit                              msg_vacated;
      bit                              pop_discarded;
      bit                              event_pop;
      int unsigned                     lost_now;
      bit          [NumEventKinds-1:0] irq_set;
      longint                          c;

      c = now;

      // ----------------------------------------------------------------------
      // Resets and time fault of this cycle
      // ----------------------------------------------------------------------
      foreach (src_rst[s]) src_rst[s] = (c == 0) || (s < src_count && !src_rst_n_q[s]);
      foreach (acc_rst[a]) acc_rst[a] = (c == 0) || (a < acc_count && !acc_rst_n_q[a]);

      backward = 1'b0;
      fault    = 1'b0;
      if (c >= FaultFirst) begin
        backward = time_last < time_before;
        fault    = backward || (time_last - time_before >= Window);
      end

      // ----------------------------------------------------------------------
      // Outputs
      // ----------------------------------------------------------------------
      out.pready    = 1'b1;
      out.req_ready = (c != 0) && (rsp_fifo.size() + pipe.size() < rsp_depth);

      rsp_present   = 1'b0;
      out.rsp       = '0;
      if (rsp_kind == RSP_REQ) begin
        if (rsp_fifo.size() != 0 && !rsp_fifo[0].discarded) begin
          rsp_present = 1'b1;
          out.rsp     = rsp_fifo[0].rsp;
        end
      end else if (msg_slot >= 0) begin
        rsp_present = 1'b1;
        out.rsp     = message_of(msg_slot);
      end
      out.rsp_valid = rsp_present;

      for (int a = 0; a < MaxAcc; a++) begin
        out.start_valid[a] = (a < acc_count) && offer[a] >= 0 && !acc_rst[a];
        out.start[a]       = '0;
        if (a < acc_count && offer[a] >= 0) begin
          out.start[a].handle = handle_of(offer[a]);
          out.start[a].word   = jobs[offer[a]].word;
        end
      end

      out.irq = (|(irq_status & irq_enable)) || (lost != 0);

      apb_access  = in.psel && in.penable;
      apb_read    = apb_access && !in.pwrite;
      apb_write   = apb_access && in.pwrite;
      read_value  = read_register(in.paddr, mapped, writable);
      // Ambiguous (10.1): the read data of an unmapped address are not given;
      // the model returns zero.
      out.prdata  = (apb_read && mapped) ? read_value : '0;
      out.pslverr = apb_access && (!mapped || (in.pwrite && !writable));

      // ----------------------------------------------------------------------
      // Handshakes
      // ----------------------------------------------------------------------
      req_take = in.req_valid && out.req_ready;
      rsp_take = rsp_present && in.rsp_ready;
      foreach (start_take[a]) start_take[a] = out.start_valid[a] && in.start_ready[a];

      foreach (counts[a, k]) counts[a][k] = 0;

      // ----------------------------------------------------------------------
      // Request stages t to t + 3
      // ----------------------------------------------------------------------
      if (req_take) begin
        request_t fresh;
        fresh        = empty_request();
        fresh.taken  = c;
        fresh.req    = in.req;
        fresh.status = ST_OK;
        fresh.slot   = -1;
        pipe.push_back(fresh);
      end

      exec_index = -1;
      foreach (pipe[i]) begin
        longint age = c - pipe[i].taken;
        if (age < PipeDepth && source_in_reset(pipe[i].req.source)) pipe[i].voided = 1'b1;
        if (age == PipeDepth) exec_index = i;
        if (pipe[i].voided) continue;
        if (age == 1) decode(pipe[i]);
        if (age == 3) check_and_allocate(pipe[i]);
      end

      // ----------------------------------------------------------------------
      // Dones
      // ----------------------------------------------------------------------
      for (int a = 0; a < acc_count; a++) begin
        if (in.done_valid[a] && !acc_rst[a]) begin
          int g = running_slot(a, in.done[a].handle);
          if (g >= 0) begin
            end_job(g, (in.done[a].code == 0) ? ST_OK : ST_JOB_ERROR, in.done[a].code);
          end else begin
            event_t ev;
            // Ambiguous (10.2): the source field of a stray done reads zero; only
            // its handle comes from the done.
            ev        = empty_event();
            ev.kind   = EVT_STRAY_DONE;
            ev.acc    = AccW'(a);
            ev.handle = in.done[a].handle;
            ev.data   = 32'(in.done[a].code);
            ev_stray[a].push_back(ev);
          end
        end
      end

      // ----------------------------------------------------------------------
      // Head departures, offer loads and sweeps, from the start of the cycle
      // ----------------------------------------------------------------------
      for (int a = 0; a < MaxAcc; a++) begin
        int head;
        int candidate;
        offer_start[a] = offer[a];
        leave[a]       = LEAVE_NONE;
        load[a]        = -1;
        sweep[a]       = -1;
        if (a >= acc_count || order[a].size() == 0) continue;

        head = order[a][0];
        if (start_take[a]) begin
          leave[a] = LEAVE_START;
        end else if (jobs[head].killed) begin
          leave[a] = LEAVE_KILL;
        end else if (offer[a] != head && jobs[head].drop_late && jobs[head].due >= 0 &&
                     jobs[head].due <= c - 1 &&
                     c - jobs[head].due >= longint'(grace[a]) + 2 && !fault) begin
          leave[a] = LEAVE_DROP;
        end

        // Ambiguous (6.2): a head removed by a cancel is not a departure, so the
        // job behind it is not a candidate in that cycle.
        candidate = head;
        if (leave[a] != LEAVE_NONE) candidate = (order[a].size() > 1) ? order[a][1] : -1;
        if ((offer[a] < 0 || start_take[a]) && !fault && !acc_rst[a] && candidate >= 0 &&
            offer_allowed(
                candidate, a
            ))
          load[a] = candidate;

        for (int i = 1; i < order[a].size(); i++) begin
          if (jobs[order[a][i]].killed) begin
            sweep[a] = order[a][i];
            break;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Execute stage t + 4: the cancel's outcome
      // ----------------------------------------------------------------------
      cancel_acc = -1;
      cancel_ok  = 1'b0;
      exec       = empty_request();
      if (exec_index >= 0) exec = pipe[exec_index];
      // Ambiguous (6.6): only a cancel past its handle check executes, so one
      // refused with ST_BAD_HANDLE does not hold back the sweep.
      if (exec_index >= 0 && !exec.voided && exec.cancel && exec.status == ST_OK) begin
        int g = exec.slot;
        cancel_acc = g / job_count;
        cancel_ok  = jobs[g].serial == exec.serial && jobs[g].state == JOB_QUEUED &&
                     !jobs[g].killed && load[cancel_acc] != g &&
                     !(leave[cancel_acc] == LEAVE_DROP && order[cancel_acc][0] == g) && !fault;
        exec.status = cancel_ok ? ST_OK : ST_NOT_QUEUED;
      end

      // ----------------------------------------------------------------------
      // Queue changes: starts, departures, sweeps, cancel and offers
      // ----------------------------------------------------------------------
      for (int a = 0; a < acc_count; a++) begin
        int head = (order[a].size() != 0) ? order[a][0] : -1;

        case (leave[a])
          LEAVE_START: begin
            longint late_value = saturate(c - (jobs[head].due + 2));
            if (offer[a] != head) $error("dispatch model: start of a job that is not the head");
            jobs[head].state    = JOB_RUNNING;
            jobs[head].started  = c;
            jobs[head].lateness = LateW'(late_value);
            counts[a][CntStarted]++;
            if (late_value > longint'(late_limit[a])) begin
              event_t ev;
              counts[a][CntLate]++;
              ev        = empty_event();
              ev.kind   = EVT_LATE_START;
              ev.acc    = AccW'(a);
              ev.source = SrcW'(jobs[head].source);
              ev.handle = handle_of(head);
              ev.data   = 32'(late_value);
              ev_late[a].push_back(ev);
            end
            void'(order[a].pop_front());
          end
          LEAVE_DROP: begin
            event_t ev;
            counts[a][CntDropped]++;
            ev        = empty_event();
            ev.kind   = EVT_DROP;
            ev.acc    = AccW'(a);
            ev.source = SrcW'(jobs[head].source);
            ev.handle = handle_of(head);
            ev.data   = 32'(saturate(c - jobs[head].due - 1));
            ev_drop[a].push_back(ev);
            end_job(head, ST_DROPPED, '0);
            void'(order[a].pop_front());
          end
          LEAVE_KILL: begin
            free_slot(head);
            void'(order[a].pop_front());
          end
          default: ;
        endcase

        if (sweep[a] >= 0 && cancel_acc != a) begin
          remove_from_queue(a, sweep[a]);
          free_slot(sweep[a]);
        end
        if (cancel_ok && cancel_acc == a) begin
          remove_from_queue(a, exec.slot);
          free_slot(exec.slot);
        end

        // Offer register
        if (acc_rst[a]) begin
          if (offer[a] >= 0) jobs[offer[a]].state = JOB_QUEUED;
          offer[a] = -1;
        end else if (offer[a] < 0 || start_take[a]) begin
          offer[a] = load[a];
          if (load[a] >= 0) jobs[load[a]].state = JOB_OFFERED;
        end
      end

      // ----------------------------------------------------------------------
      // Accelerator resets end running jobs
      // ----------------------------------------------------------------------
      for (int a = 0; a < acc_count; a++) begin
        int unsigned ended = 0;
        if (!acc_rst[a]) continue;
        for (int s = 0; s < job_count; s++) begin
          int g = a * job_count + s;
          if (jobs[g].state == JOB_RUNNING) begin
            end_job(g, ST_ACCEL_RESET, '0);
            ended++;
          end
        end
        if (ended != 0) begin
          event_t ev;
          counts[a][CntReset] += ended;
          ev      = empty_event();
          ev.kind = EVT_ACC_RESET;
          ev.acc  = AccW'(a);
          ev.data = 32'(ended);
          ev_reset[a].push_back(ev);
        end
      end

      // ----------------------------------------------------------------------
      // Execute stage t + 4: insertion and response
      // ----------------------------------------------------------------------
      rsp_write = 1'b0;
      rsp_new   = '{rsp: '0, source: 0, discarded: 1'b0};
      if (exec_index >= 0 && !exec.voided) begin
        // Ambiguous (8.3): a submit queued and killed because its source is in
        // reset in t + 4 was accepted, so SUBMITTED counts it.
        if (!exec.cancel && exec.status == ST_OK) begin
          insert_job(exec);
          counts[exec.slot/job_count][CntSubmitted]++;
        end
        // Ambiguous (5.2): a refused request whose source is in reset in t + 4
        // writes no response either, like an accepted submit or a cancel.
        if (!source_in_reset(exec.req.source)) begin
          rsp_write         = 1'b1;
          rsp_new.source    = exec.req.source;
          rsp_new.discarded = 1'b0;
          rsp_new.rsp       = response_of(exec);
        end
      end
      if (exec_index >= 0) pipe.delete(exec_index);

      // ----------------------------------------------------------------------
      // Time fault removes the queued jobs
      // ----------------------------------------------------------------------
      if (fault) begin
        event_t ev;
        for (int a = 0; a < acc_count; a++) begin
          int keep[$];
          for (int i = 0; i < order[a].size(); i++) begin
            int g = order[a][i];
            if (g == offer_start[a]) begin
              keep.push_back(g);
              continue;
            end
            // Kill marks of f count, and every job removed here gets one when
            // its source is in reset in f.
            if (jobs[g].killed || source_in_reset(jobs[g].source)) free_slot(g);
            else end_job(g, ST_TIME_FAULT, '0);
          end
          order[a] = keep;
        end
        ev          = empty_event();
        ev.kind     = EVT_TIME_FAULT;
        ev.backward = backward;
        ev.data     = time_last[31:0];
        ev_fault.push_back(ev);
      end

      // ----------------------------------------------------------------------
      // Kill marks of sources in reset
      // ----------------------------------------------------------------------
      for (int a = 0; a < acc_count; a++)
      for (int i = 0; i < order[a].size(); i++)
      if (source_in_reset(jobs[order[a][i]].source) && offer[a] != order[a][i])
        jobs[order[a][i]].killed = 1'b1;

      // ----------------------------------------------------------------------
      // Response channel
      // ----------------------------------------------------------------------
      msg_start_empty = (msg_slot < 0);
      msg_vacated     = 1'b0;
      pop_discarded   = (rsp_kind == RSP_REQ) && rsp_fifo.size() != 0 && rsp_fifo[0].discarded;

      // Discards of sources in reset, except the presented transfer
      foreach (rsp_fifo[i])
      if (source_in_reset(rsp_fifo[i].source) && !(rsp_present && rsp_kind == RSP_REQ && i == 0))
        rsp_fifo[i].discarded = 1'b1;

      for (int g = 0; g < slot_total; g++) begin
        if (jobs[g].state != JOB_ENDED || jobs[g].ended > c - 1) continue;
        if (!source_in_reset(jobs[g].source)) continue;
        if (rsp_present && rsp_kind == RSP_END && msg_slot == g) continue;
        if (msg_slot == g) begin
          msg_slot    = -1;
          msg_vacated = 1'b1;
        end
        free_slot(g);
      end

      // Transfer taken, or discarded head removed
      if (rsp_take) begin
        if (rsp_kind == RSP_REQ) begin
          void'(rsp_fifo.pop_front());
        end else begin
          free_slot(msg_slot);
          msg_slot    = -1;
          msg_vacated = 1'b1;
        end
        last_taken = rsp_kind;
      end else if (pop_discarded) begin
        void'(rsp_fifo.pop_front());
      end

      // Message register load, round robin over the pending slots
      if (msg_start_empty || msg_vacated) begin
        for (int i = 0; i < slot_total; i++) begin
          int g = (msg_next + i) % slot_total;
          if (jobs[g].state == JOB_ENDED && jobs[g].ended <= c - 2 && g != msg_slot) begin
            msg_slot = g;
            msg_next = (g + 1) % slot_total;
            break;
          end
        end
      end

      if (rsp_write) rsp_fifo.push_back(rsp_new);
      if (rsp_fifo.size() > rsp_depth) $error("dispatch model: response FIFO overflow");

      // Kind that has the channel next cycle
      if (!(rsp_present && !in.rsp_ready)) begin
        // Ambiguous (7.1): a FIFO that holds only discarded entries counts as
        // holding an entry, so it can take the channel for their removal.
        bit fifo_holds = rsp_fifo.size() != 0;
        bit msg_holds = msg_slot >= 0;
        if (fifo_holds && msg_holds) rsp_kind = (last_taken == RSP_REQ) ? RSP_END : RSP_REQ;
        else if (fifo_holds) rsp_kind = RSP_REQ;
        else if (msg_holds) rsp_kind = RSP_END;
      end

      // ----------------------------------------------------------------------
      // Monitor: events and counts of the cycle before
      // ----------------------------------------------------------------------
      event_pop = apb_read && in.paddr == RegEventData && event_fifo.size() != 0;
      if (event_pop) void'(event_fifo.pop_front());

      lost_now = 0;
      irq_set  = '0;
      if (events_seen.size() != 0) begin
        if (event_fifo.size() < event_depth) begin
          event_fifo.push_back(events_seen[0]);
          irq_set[events_seen[0].kind-1] = 1'b1;
          lost_now = events_seen.size() - 1;
        end else begin
          lost_now = events_seen.size();
        end
      end

      foreach (counters[a, k]) counters[a][k] += CountW'(counts_seen[a][k]);

      // Register writes, then the monitor's own changes
      // Ambiguous (8.2, 10.2): a W1C write and a set of the same bit in one
      // cycle leave the bit set, so no event or fault goes unseen.
      if (apb_write && mapped && writable) write_register(in.paddr, in.pwdata);
      irq_status = irq_status | irq_set;
      if (fault_seen) fault_status = fault_status | {!backward_seen, backward_seen, 1'b1};
      // Ambiguous (10.2): LOST has no stated width; it is 32 bits and wraps
      // like the counters.
      if (apb_write && mapped && in.paddr == RegLost) lost = 32'(lost_now);
      else lost = lost + 32'(lost_now);

      // Events and counts of this cycle, in the FIFO's order
      events_seen.delete();
      foreach (ev_fault[i]) events_seen.push_back(ev_fault[i]);
      for (int a = 0; a < acc_count; a++) begin
        for (int i = 0; i < ev_reset[a].size(); i++) events_seen.push_back(ev_reset[a][i]);
        for (int i = 0; i < ev_stray[a].size(); i++) events_seen.push_back(ev_stray[a][i]);
        for (int i = 0; i < ev_drop[a].size(); i++) events_seen.push_back(ev_drop[a][i]);
        for (int i = 0; i < ev_late[a].size(); i++) events_seen.push_back(ev_late[a][i]);
      end
      foreach (counts[a, k]) counts_seen[a][k] = counts[a][k];
      fault_seen    = fault;
      backward_seen = backward;

      // ----------------------------------------------------------------------
      // Due cycles, registered inputs
      // ----------------------------------------------------------------------
      for (int g = 0; g < slot_total; g++) begin
        if (!(jobs[g].state inside {JOB_ALLOCATED, JOB_QUEUED, JOB_OFFERED})) continue;
        if (jobs[g].due < 0 && key_at_or_before(jobs[g].key, in.time_base[KeyW-1:0]))
          jobs[g].due = c;
      end

      time_before = time_last;
      time_last   = in.time_base;
      src_rst_n_q = in.src_rst_n;
      acc_rst_n_q = in.acc_rst_n;
      now++;
    endfunction

    // ========================================================================
    // Request stages
    // ========================================================================
    // t + 1: opcode, accelerator and enable checks, symbol conversion with
    // the registers at the start of t + 1
    protected function void decode(ref request_t r);
      sau_dispatch_sym_start_t symbol;
      sau_dispatch_abs_start_t absolute;
      longint unsigned         cycle_value;

      if (r.req.op == JOB_CANCEL) begin
        r.cancel = 1'b1;
        return;
      end
      if (r.req.op != JOB_SUBMIT) begin
        r.status = ST_BAD_OP;
        return;
      end
      if (r.req.acc >= acc_count) begin
        r.status = ST_RANGE;
        return;
      end
      if (!acc_enable[r.req.acc]) begin
        r.status = ST_DISABLED;
        return;
      end

      if (r.req.form == FORM_SYMBOL) begin
        symbol = r.req.start;
        if (symbol.hsf >= hsf_count || symbol.sym >= sym_count || symbol.sym >= sym_entries) begin
          r.status = ST_RANGE;
          return;
        end
        cycle_value = longint'(symbol.hsf) * longint'(hsf_cycles) +
                      longint'(sym_start[symbol.sym]) + longint'(symbol.offset);
        if (cycle_value >= CycleSpan) begin
          r.status = ST_RANGE;
          return;
        end
        r.key = {symbol.frame, CycleW'(cycle_value)};
      end else begin
        absolute = r.req.start;
        r.key    = {absolute.frame, absolute.cycle};
      end
    endfunction

    // t + 3: lead check against T(t + 2), slot allocation, handle check
    protected function void check_and_allocate(ref request_t r);
      if (r.cancel) begin
        sau_dispatch_handle_t handle = r.req.word[HandleW-1:0];
        int g;
        if (handle.acc >= acc_count || handle.slot >= job_count) begin
          r.status = ST_BAD_HANDLE;
          return;
        end
        g = handle.acc * job_count + handle.slot;
        if (jobs[g].state == JOB_FREE || jobs[g].gen != handle.gen ||
            jobs[g].source != r.req.source) begin
          r.status = ST_BAD_HANDLE;
          return;
        end
        r.slot   = g;
        r.serial = jobs[g].serial;
        return;
      end

      if (r.status != ST_OK) return;
      begin
        longint unsigned lead = (longint'(r.key) - longint'(time_last[KeyW-1:0])) & (KeySpan - 1);
        int unsigned     acc = r.req.acc;
        int              g = -1;
        if (lead < min_lead || lead >= Window) begin
          r.status = ST_LATE;
          return;
        end
        for (int i = 0; i < job_count; i++) begin
          int unsigned s = (alloc_ptr[acc] + i) % job_count;
          if (jobs[acc*job_count+s].state == JOB_FREE) begin
            g = acc * job_count + s;
            alloc_ptr[acc] = (s + 1) % job_count;
            break;
          end
        end
        if (g < 0) begin
          r.status = ST_FULL;
          return;
        end
        jobs[g]           = empty_job();
        jobs[g].state     = JOB_ALLOCATED;
        jobs[g].serial    = serial_next++;
        jobs[g].gen       = next_gen[g];
        next_gen[g]       = next_gen[g] + 1'b1;
        jobs[g].source    = r.req.source;
        jobs[g].tag       = r.req.tag;
        jobs[g].key       = r.key;
        jobs[g].accepted  = r.taken;
        jobs[g].due       = -1;
        jobs[g].drop_late = r.req.drop_late;
        jobs[g].word      = r.req.word;
        jobs[g].started   = -1;
        jobs[g].ended     = -1;
        r.slot            = g;
        r.start_time      = time_last + lead;
      end
    endfunction

    // t + 4: place an accepted submit behind every job due by T(t + 2) and
    // every job whose key is at or before its own
    protected function void insert_job(request_t r);
      int          g = r.slot;
      int unsigned a = g / job_count;
      int          position = 0;
      // Ambiguous (5.5): where the jobs to stand behind are not a prefix of the
      // queue, the new job goes behind the last of them.
      for (int i = 0; i < order[a].size(); i++) begin
        int j = order[a][i];
        if ((jobs[j].due >= 0 && jobs[j].due <= r.taken + 2) || key_at_or_before(
                jobs[j].key, r.key
            ))
          position = i + 1;
      end
      // Behind the job that loads the offer in t + 4, which can be due only
      // since t + 3
      if (position == 0 && offer[a] >= 0) position = 1;
      order[a].insert(position, g);
      jobs[g].state = JOB_QUEUED;
    endfunction

    protected function sau_dispatch_rsp_t response_of(request_t r);
      sau_dispatch_rsp_t rsp;
      rsp        = '0;
      rsp.kind   = RSP_REQ;
      rsp.source = r.req.source;
      rsp.tag    = r.req.tag;
      rsp.status = r.status;
      if (r.cancel) begin
        rsp.handle = r.req.word[HandleW-1:0];
      end else if (r.status == ST_OK) begin
        rsp.handle = handle_of(r.slot);
        rsp.data   = r.start_time;
      end
      return rsp;
    endfunction

    // ========================================================================
    // Jobs
    // ========================================================================
    protected function bit offer_allowed(int g, int unsigned a);
      longint c = now;
      if (jobs[g].due < 0 || jobs[g].due > c - 1) return 1'b0;
      if (jobs[g].killed || source_in_reset(jobs[g].source)) return 1'b0;
      if (jobs[g].drop_late && c - jobs[g].due > longint'(grace[a]) + 1) return 1'b0;
      return 1'b1;
    endfunction

    // Ends that send a message. Ambiguous (3.4, 6.5): a drop's message carries
    // lateness zero, as the job never started, not its drop lateness.
    protected function void end_job(int g, sau_dispatch_status_e status, bit [CodeW-1:0] code);
      jobs[g].state      = JOB_ENDED;
      jobs[g].ended      = now;
      jobs[g].end_status = status;
      jobs[g].end_code   = (status inside {ST_OK, ST_JOB_ERROR}) ? code : '0;
      if (jobs[g].started < 0) jobs[g].lateness = '0;
    endfunction

    protected function void free_slot(int g);
      jobs[g].state  = JOB_FREE;
      jobs[g].killed = 1'b0;
    endfunction

    protected function void remove_from_queue(int unsigned a, int g);
      for (int i = 0; i < order[a].size(); i++) begin
        if (order[a][i] == g) begin
          order[a].delete(i);
          return;
        end
      end
      $error("dispatch model: job %0d not in queue %0d", g, a);
    endfunction

    protected function int running_slot(int unsigned a, sau_dispatch_handle_t handle);
      int g;
      if (handle.acc != a || handle.slot >= job_count) return -1;
      g = a * job_count + handle.slot;
      if (jobs[g].state != JOB_RUNNING || jobs[g].gen != handle.gen) return -1;
      return g;
    endfunction

    protected function sau_dispatch_rsp_t message_of(int g);
      sau_dispatch_rsp_t rsp;
      rsp                         = '0;
      rsp.kind                    = RSP_END;
      rsp.source                  = SrcW'(jobs[g].source);
      rsp.tag                     = jobs[g].tag;
      rsp.status                  = jobs[g].end_status;
      rsp.handle                  = handle_of(g);
      rsp.data[EndLateLsb+:LateW] = jobs[g].lateness;
      rsp.data[EndCodeLsb+:CodeW] = jobs[g].end_code;
      return rsp;
    endfunction

    protected function sau_dispatch_handle_t handle_of(int g);
      sau_dispatch_handle_t handle;
      handle.acc  = AccW'(g / job_count);
      handle.slot = SlotW'(g % job_count);
      handle.gen  = jobs[g].gen;
      return handle;
    endfunction

    protected function int slot_of(sau_dispatch_handle_t handle);
      int g;
      if (handle.acc >= acc_count || handle.slot >= job_count) return -1;
      g = handle.acc * job_count + handle.slot;
      if (jobs[g].state == JOB_FREE || jobs[g].gen != handle.gen) return -1;
      return g;
    endfunction

    // Ambiguous (1.2, 9.2): a source at or above num_src has no reset port,
    // so it is in reset only in cycle R.
    protected function bit source_in_reset(int unsigned s);
      if (s >= MaxSrc) return 1'b0;
      return src_rst[s];
    endfunction

    protected function longint saturate(longint value);
      return (value > LateMax) ? LateMax : value;
    endfunction

    // ========================================================================
    // Registers
    // ========================================================================
    // Ambiguous (10.1): an address that is not a listed offset, a misaligned
    // one included, is unmapped and answers with an error.
    protected function bit [31:0] read_register(bit [ApbAddrW-1:0] addr, output bit mapped,
                                                output bit writable);
      int unsigned offset = addr;
      mapped   = 1'b1;
      writable = 1'b0;
      case (offset)
        RegId: return IdValue;
        RegConfig:
        return (32'(sym_entries & 'hff) << 24) | (32'(job_count & 'hff) << 16) |
            (32'(acc_count & 'hf) << 8) | 32'(src_count & 'hff);
        RegAccEnable: begin
          writable = 1'b1;
          return 32'(acc_enable & acc_mask());
        end
        RegHsfCycles: begin
          writable = 1'b1;
          return 32'(hsf_cycles);
        end
        RegHsfCount: begin
          writable = 1'b1;
          return 32'(hsf_count);
        end
        RegSymCount: begin
          writable = 1'b1;
          return 32'(sym_count);
        end
        RegIrqEnable: begin
          writable = 1'b1;
          return 32'(irq_enable);
        end
        RegIrqStatus: begin
          writable = 1'b1;
          return 32'(irq_status);
        end
        RegFaultStatus: begin
          writable = 1'b1;
          return 32'(fault_status);
        end
        RegEventLevel: return 32'(event_fifo.size());
        RegEventInfo: return (event_fifo.size() != 0) ? event_info(event_fifo[0]) : '0;
        RegEventData: return (event_fifo.size() != 0) ? event_fifo[0].data : '0;
        RegLost: begin
          writable = 1'b1;
          return lost;
        end
        default: ;
      endcase

      for (int a = 0; a < acc_count; a++) begin
        if (offset == RegGrace + 4 * a) begin
          writable = 1'b1;
          return 32'(grace[a]);
        end
        if (offset == RegLateLimit + 4 * a) begin
          writable = 1'b1;
          return 32'(late_limit[a]);
        end
        if (offset == RegQueueLevel + 4 * a)
          return (32'(live_slots(a) & 'h3f) << 8) | 32'(order[a].size() & 'h3f);
        for (int k = 0; k < CounterCount; k++)
        if (offset == RegCounters + CounterStride * a + 4 * k) return counters[a][k];
      end
      for (int s = 0; s < sym_entries; s++) begin
        if (offset == RegSymStart + 4 * s) begin
          writable = 1'b1;
          return 32'(sym_start[s]);
        end
      end

      mapped = 1'b0;
      return '0;
    endfunction

    // Writable registers only; strobes are taken as all ones
    protected function void write_register(bit [ApbAddrW-1:0] addr, bit [31:0] data);
      int unsigned offset = addr;
      case (offset)
        RegAccEnable:   acc_enable = MaxAcc'(data) & acc_mask();
        RegHsfCycles:   hsf_cycles = data[HsfCyclesW-1:0];
        RegHsfCount:    hsf_count = data[HsfW-1:0];
        RegSymCount:    sym_count = data[SymCountW-1:0];
        RegIrqEnable:   irq_enable = data[NumEventKinds-1:0];
        RegIrqStatus:   irq_status = irq_status & ~data[NumEventKinds-1:0];
        RegFaultStatus: fault_status = fault_status & ~data[2:0];
        RegLost:        ;
        default: begin
          for (int a = 0; a < acc_count; a++) begin
            if (offset == RegGrace + 4 * a) grace[a] = data[LimitW-1:0];
            if (offset == RegLateLimit + 4 * a) late_limit[a] = data[LimitW-1:0];
          end
          for (int s = 0; s < sym_entries; s++)
          if (offset == RegSymStart + 4 * s) sym_start[s] = data[SymStartW-1:0];
        end
      endcase
    endfunction

    protected function bit [MaxAcc-1:0] acc_mask();
      return MaxAcc'((64'd1 << acc_count) - 1);
    endfunction

    protected function bit [31:0] event_info(event_t ev);
      bit [31:0] value = '0;
      value[2:0]   = ev.kind;
      value[3]     = ev.backward;
      value[5:4]   = ev.acc;
      value[12:8]  = ev.source;
      value[30:16] = ev.handle;
      return value;
    endfunction

    // ========================================================================
    // Empty records
    // ========================================================================
    protected function job_t empty_job();
      job_t job;
      job.state      = JOB_FREE;
      job.serial     = 0;
      job.gen        = '0;
      job.source     = 0;
      job.tag        = '0;
      job.key        = '0;
      job.accepted   = -1;
      job.due        = -1;
      job.drop_late  = 1'b0;
      job.word       = '0;
      job.killed     = 1'b0;
      job.started    = -1;
      job.lateness   = '0;
      job.ended      = -1;
      job.end_status = ST_OK;
      job.end_code   = '0;
      return job;
    endfunction

    protected function request_t empty_request();
      request_t r;
      r.taken      = -1;
      r.req        = '0;
      r.voided     = 1'b0;
      r.cancel     = 1'b0;
      r.status     = ST_OK;
      r.key        = '0;
      r.start_time = '0;
      r.slot       = -1;
      r.serial     = 0;
      return r;
    endfunction

    protected function event_t empty_event();
      event_t ev;
      ev.kind     = EVT_NONE;
      ev.backward = 1'b0;
      ev.acc      = '0;
      ev.source   = '0;
      ev.handle   = '0;
      ev.data     = '0;
      return ev;
    endfunction

  endclass

endpackage
