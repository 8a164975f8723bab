// ============================================================================
// lock_bank_tb_pkg.sv
// Lock bank testbench configuration and reference model
// ============================================================================
package lock_bank_tb_pkg;

  import sau_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  localparam sau_cfg_t TbCfg = '{
      num_req: 4,
      num_cores: 2,
      num_locks: 8,
      num_lock_banks: 2,
      ticket_bits: 8,
      num_mem_banks: 1,
      lanes_per_bank: 2,
      words_per_bank: 8,
      doorbells_per_core: 4,
      num_classes: 4,
      port_queue_depth: 2,
      release_queue_depth: 2,
      fabric_table_depth: 8,
      event_fifo_depth: 4,
      drain_quiet_cycles: 8,
      age_bits: 6,
      fabric: 1'b0
  };

  // Same sizes with 4-bit tickets, as in the formal configuration
  localparam sau_cfg_t TbNarrowCfg = '{
      num_req: TbCfg.num_req,
      num_cores: TbCfg.num_cores,
      num_locks: TbCfg.num_locks,
      num_lock_banks: TbCfg.num_lock_banks,
      ticket_bits: 4,
      num_mem_banks: TbCfg.num_mem_banks,
      lanes_per_bank: TbCfg.lanes_per_bank,
      words_per_bank: TbCfg.words_per_bank,
      doorbells_per_core: TbCfg.doorbells_per_core,
      num_classes: TbCfg.num_classes,
      port_queue_depth: TbCfg.port_queue_depth,
      release_queue_depth: TbCfg.release_queue_depth,
      fabric_table_depth: TbCfg.fabric_table_depth,
      event_fifo_depth: TbCfg.event_fifo_depth,
      drain_quiet_cycles: TbCfg.drain_quiet_cycles,
      age_bits: TbCfg.age_bits,
      fabric: TbCfg.fabric
  };

  localparam int NumReq = TbCfg.num_req;
  localparam int NumLocks = TbCfg.num_locks;
  localparam int NumBanks = TbCfg.num_lock_banks;

  // ==========================================================================
  // Transactions
  // ==========================================================================
  typedef struct {
    bit         valid;
    sau_event_e kind;
    int         req;
    int         lock;
    int         ticket;
  } tb_event_t;

  typedef struct {
    bit              valid;
    int              req;
    int              status;
    longint unsigned data;
  } tb_rsp_t;

  typedef struct {
    bit          valid;
    int          status;
    int          state;
    int          owner;
    int          next;
    int          serving;
    int unsigned hold_start;
  } tb_cmd_rsp_t;

  // Grant, broadcast, release push and drop share one shape
  typedef struct {
    bit valid;
    int req;
    int lock;
    int ticket;
  } tb_note_t;

  typedef enum int {
    M_FREE      = 0,
    M_HELD      = 1,
    M_RELEASING = 2
  } m_lock_e;

  typedef enum int {
    W_FREE     = 0,
    W_WAITING  = 1,
    W_CANCELED = 2
  } m_wait_e;

  function automatic int bank_of(int lock);
    return lock % NumBanks;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Cycle model of the lock banks and waiter table, taken from the ticket
  // lock rules of the interface specification. begin_cycle() exposes the
  // registered outputs of a new cycle, and eval() makes the cycle's decisions
  // on the tables as they stood at its start.
  class lock_model;

    // Locks
    m_lock_e     lk_state         [  NumLocks];
    int          lk_owner         [  NumLocks];
    int          lk_next          [  NumLocks];
    int          lk_serving       [  NumLocks];
    int unsigned lk_hold          [  NumLocks];

    // Wait entries and canceled records
    m_wait_e     w_state          [    NumReq];
    int          w_lock           [    NumReq];
    int          w_ticket         [    NumReq];
    bit          c_busy           [    NumReq];
    int          c_lock           [    NumReq];
    int          c_ticket         [    NumReq];

    // Start-of-cycle copies, also what the waiter outputs show
    m_wait_e     s_state          [    NumReq];
    int          s_lock           [    NumReq];
    int          s_ticket         [    NumReq];
    bit          s_busy           [    NumReq];
    int          s_clock          [    NumReq];
    int          s_cticket        [    NumReq];

    // Per bank pipeline
    tb_event_t   pending          [  NumBanks];
    bit          sweeping         [  NumBanks];
    int          sw_lock          [  NumBanks];
    int          sw_ticket        [  NumBanks];
    int          sw_skips         [  NumBanks];

    // Outputs of the current cycle
    bit          busy_now         [  NumBanks];
    tb_rsp_t     rsp_now          [  NumBanks];
    tb_cmd_rsp_t cmd_now          [  NumBanks];
    tb_note_t    bcast_now        [  NumBanks];
    tb_note_t    grant_now        [  NumBanks];
    tb_note_t    push_now         [  NumBanks];
    tb_note_t    drop_now         [  NumBanks];

    // Registered outputs of the next cycle
    bit          busy_nxt         [  NumBanks];
    tb_rsp_t     rsp_nxt          [  NumBanks];
    tb_cmd_rsp_t cmd_nxt          [  NumBanks];
    tb_note_t    bcast_nxt        [  NumBanks];

    bit          entry_taken      [    NumReq];

    // Statistics
    int          skip_hist        [NumReq + 1];
    int          grants;
    int          frees;
    int          stale_retires;
    int          drops;
    int          reset_cancels;
    int          record_moves;
    int          canceled_entries;
    int          errors;
    string       last_error;

    int          ticket_mod;

    function new(int ticket_bits);
      ticket_mod = 1 << ticket_bits;
      reset();
      foreach (skip_hist[i]) skip_hist[i] = 0;
      grants           = 0;
      frees            = 0;
      stale_retires    = 0;
      drops            = 0;
      reset_cancels    = 0;
      record_moves     = 0;
      canceled_entries = 0;
      errors           = 0;
    endfunction

    function void reset();
      for (int l = 0; l < NumLocks; l++) begin
        lk_state[l]   = M_FREE;
        lk_owner[l]   = -1;
        lk_next[l]    = 0;
        lk_serving[l] = 0;
        lk_hold[l]    = 0;
      end
      for (int r = 0; r < NumReq; r++) begin
        w_state[r]  = W_FREE;
        w_lock[r]   = 0;
        w_ticket[r] = 0;
        c_busy[r]   = 0;
        c_lock[r]   = 0;
        c_ticket[r] = 0;
      end
      for (int b = 0; b < NumBanks; b++) begin
        pending[b]   = '{default: 0, kind: EV_TAKE};
        sweeping[b]  = 0;
        sw_lock[b]   = 0;
        sw_ticket[b] = 0;
        sw_skips[b]  = 0;
        busy_nxt[b]  = 0;
        rsp_nxt[b]   = '{default: 0};
        cmd_nxt[b]   = '{default: 0};
        bcast_nxt[b] = '{default: 0};
      end
      snapshot();
      begin_cycle();
    endfunction

    function void snapshot();
      s_state   = w_state;
      s_lock    = w_lock;
      s_ticket  = w_ticket;
      s_busy    = c_busy;
      s_clock   = c_lock;
      s_cticket = c_ticket;
    endfunction

    function void begin_cycle();
      busy_now  = busy_nxt;
      rsp_now   = rsp_nxt;
      cmd_now   = cmd_nxt;
      bcast_now = bcast_nxt;
      snapshot();
    endfunction

    function int wrap(int ticket);
      return ticket % ticket_mod;
    endfunction

    function void model_error(string msg);
      errors++;
      last_error = msg;
    endfunction

    function tb_cmd_rsp_t lock_view(int lock, int status);
      tb_cmd_rsp_t view;
      view.valid      = 1;
      view.status     = status;
      view.state      = int'(lk_state[lock]);
      view.owner      = (lk_state[lock] == M_FREE) ? 0 : lk_owner[lock];
      view.next       = lk_next[lock];
      view.serving    = lk_serving[lock];
      view.hold_start = lk_hold[lock];
      return view;
    endfunction

    // Cancel of a WAITING entry, by port or by requester reset
    function void cancel_wait(int r);
      if (!s_busy[r]) begin
        c_busy[r]   = 1;
        c_lock[r]   = s_lock[r];
        c_ticket[r] = s_ticket[r];
        w_state[r]  = W_FREE;
        record_moves++;
      end else begin
        w_state[r] = W_CANCELED;
        canceled_entries++;
      end
    endfunction

    function void start_sweep(int b, int lock);
      sweeping[b]  = 1;
      sw_lock[b]   = lock;
      sw_ticket[b] = wrap(lk_serving[lock] + 1);
      sw_skips[b]  = 0;
      busy_nxt[b]  = 1;
    endfunction

    function void execute(int b, tb_event_t ev, bit in_reset[NumReq], int unsigned stamp);
      int l;
      int r;
      l = ev.lock;
      r = ev.req;
      if (ev.kind inside {EV_TAKE, EV_RELEASE, EV_CANCEL} && in_reset[r]) return;

      case (ev.kind)
        EV_TAKE: begin
          rsp_nxt[b] = '{valid: 1, req: r, status: 0, data: 0};
          if (s_state[r] != W_FREE) begin
            rsp_nxt[b].status = ST_WAIT_BUSY;
          end else if (lk_state[l] != M_FREE && lk_owner[l] == r) begin
            rsp_nxt[b].status = ST_OWN_LOCK;
          end else if (s_busy[r] && s_clock[r] == l) begin
            rsp_nxt[b].status = ST_CANCEL_PENDING;
          end else begin
            int ticket;
            bit granted;
            ticket     = lk_next[l];
            lk_next[l] = wrap(ticket + 1);
            granted    = lk_state[l] == M_FREE;
            if (granted) begin
              lk_state[l] = M_HELD;
              lk_owner[l] = r;
              lk_hold[l]  = stamp;
            end else begin
              w_state[r]  = W_WAITING;
              w_lock[r]   = l;
              w_ticket[r] = ticket;
            end
            rsp_nxt[b].status = ST_OK;
            rsp_nxt[b].data   = longint'(ticket) | (longint'(granted) << 8);
          end
        end

        EV_RELEASE: begin
          rsp_nxt[b] = '{valid: 1, req: r, status: ST_OK, data: 0};
          if (lk_state[l] == M_HELD && lk_owner[l] == r) begin
            lk_state[l] = M_RELEASING;
            push_now[b] = '{valid: 1, req: r, lock: l, ticket: lk_serving[l]};
          end else if (lk_state[l] == M_HELD) begin
            rsp_nxt[b].status = ST_NOT_OWNER;
          end else begin
            rsp_nxt[b].status = ST_NOT_HELD;
          end
        end

        EV_CANCEL: begin
          rsp_nxt[b] = '{valid: 1, req: r, status: ST_NO_WAIT, data: 0};
          if (s_state[r] == W_WAITING && s_lock[r] == l) begin
            rsp_nxt[b].status = ST_OK;
            rsp_nxt[b].data   = s_ticket[r];
            cancel_wait(r);
          end
        end

        EV_COMPLETE: begin
          if (lk_state[l] == M_RELEASING && lk_owner[l] == r && lk_serving[l] == ev.ticket) begin
            start_sweep(b, l);
          end else begin
            stale_retires++;
          end
        end

        EV_FORCE: begin
          if (lk_state[l] inside {M_HELD, M_RELEASING} && lk_serving[l] == ev.ticket) begin
            cmd_nxt[b] = lock_view(l, ST_OK);
            // The old holder's release leaves its queue in this cycle.
            if (lk_state[l] == M_RELEASING) begin
              drop_now[b] = '{valid: 1, req: lk_owner[l], lock: l, ticket: lk_serving[l]};
              drops++;
            end
            lk_owner[l] = -1;
            start_sweep(b, l);
          end else begin
            cmd_nxt[b] = lock_view(l, ST_STALE);
          end
        end

        EV_INSPECT: begin
          cmd_nxt[b] = lock_view(l, ST_OK);
        end

        default: model_error($sformatf("unknown event kind %0d", ev.kind));
      endcase
    endfunction

    function void sweep_step(int b, bit in_reset[NumReq], int unsigned stamp);
      int l;
      int t;
      int found_entry;
      int found_record;
      l            = sw_lock[b];
      t            = sw_ticket[b];
      found_entry  = -1;
      found_record = -1;

      if (t == lk_next[l]) begin
        lk_state[l]   = M_FREE;
        lk_owner[l]   = -1;
        lk_serving[l] = t;
        sweeping[b]   = 0;
        bcast_nxt[b]  = '{valid: 1, req: 0, lock: l, ticket: t};
        skip_hist[sw_skips[b]]++;
        frees++;
        return;
      end

      for (int r = 0; r < NumReq; r++) begin
        if (s_state[r] != W_FREE && s_lock[r] == l && s_ticket[r] == t) found_entry = r;
        if (s_busy[r] && s_clock[r] == l && s_cticket[r] == t) found_record = r;
      end

      if (found_entry >= 0 && s_state[found_entry] == W_WAITING && !in_reset[found_entry]) begin
        lk_state[l]              = M_HELD;
        lk_owner[l]              = found_entry;
        lk_serving[l]            = t;
        lk_hold[l]               = stamp;
        w_state[found_entry]     = W_FREE;
        entry_taken[found_entry] = 1;
        sweeping[b]              = 0;
        grant_now[b]             = '{valid: 1, req: found_entry, lock: l, ticket: t};
        bcast_nxt[b]             = '{valid: 1, req: 0, lock: l, ticket: t};
        skip_hist[sw_skips[b]]++;
        grants++;
      end else if (found_entry >= 0) begin
        w_state[found_entry]     = W_FREE;
        entry_taken[found_entry] = 1;
        sw_ticket[b]             = wrap(t + 1);
        sw_skips[b]++;
        busy_nxt[b] = 1;
      end else if (found_record >= 0) begin
        c_busy[found_record] = 0;
        sw_ticket[b]         = wrap(t + 1);
        sw_skips[b]++;
        busy_nxt[b] = 1;
      end else begin
        model_error($sformatf("lock %0d ticket %0d has no holder", l, t));
        sweeping[b] = 0;
      end
    endfunction

    // Executes the events accepted last cycle, steps running sweeps, applies
    // requester-reset cancels and takes this cycle's events.
    function void eval(tb_event_t accepted[NumBanks], bit in_reset[NumReq], int unsigned stamp);
      foreach (entry_taken[r]) entry_taken[r] = 0;
      for (int b = 0; b < NumBanks; b++) begin
        busy_nxt[b]  = 0;
        rsp_nxt[b]   = '{default: 0};
        cmd_nxt[b]   = '{default: 0};
        bcast_nxt[b] = '{default: 0};
        grant_now[b] = '{default: 0};
        push_now[b]  = '{default: 0};
        drop_now[b]  = '{default: 0};
      end

      for (int b = 0; b < NumBanks; b++) begin
        if (pending[b].valid && sweeping[b]) begin
          model_error($sformatf("bank %0d took an event during a sweep", b));
        end
        if (pending[b].valid) execute(b, pending[b], in_reset, stamp);
        else if (sweeping[b]) sweep_step(b, in_reset, stamp);
      end

      for (int r = 0; r < NumReq; r++) begin
        if (in_reset[r] && s_state[r] == W_WAITING && !entry_taken[r]) begin
          cancel_wait(r);
          reset_cancels++;
        end
      end

      for (int b = 0; b < NumBanks; b++) begin
        if (accepted[b].valid && busy_now[b]) begin
          model_error($sformatf("event offered to busy bank %0d", b));
        end
        pending[b] = accepted[b];
        if (accepted[b].valid && accepted[b].kind inside {EV_COMPLETE, EV_FORCE}) begin
          busy_nxt[b] = 1;
        end
      end
    endfunction

  endclass

endpackage
