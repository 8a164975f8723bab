// ============================================================================
// sau_coverage.svh
// Functional coverage of the cluster ports
// ============================================================================

// ============================================================================
// Sample kinds
// ============================================================================
typedef enum int {
  FWD_EXECUTE,
  FWD_WRITE_BACK,
  FWD_WRITTEN,
  FWD_RAM
} sau_fwd_e;

typedef enum int {
  TAKE_GRANTED,
  TAKE_UPGRADED,
  TAKE_WAITING,
  TAKE_WAIT_BUSY,
  TAKE_OWN_LOCK,
  TAKE_CANCEL_PENDING
} sau_take_kind_e;

typedef enum int {
  RELEASE_OK,
  RELEASE_NOT_OWNER,
  RELEASE_DOUBLE,
  RELEASE_NOT_HELD
} sau_release_kind_e;

typedef enum int {
  CANCEL_OK,
  CANCEL_NO_WAIT,
  CANCEL_RACE_FIRST,
  CANCEL_RACE_SECOND
} sau_cancel_kind_e;

typedef enum int {
  ERR_BAD_OP,
  ERR_MEM_RANGE,
  ERR_MISALIGNED,
  ERR_LOCK_RANGE,
  ERR_DB_RANGE,
  ERR_IN_RESET
} sau_error_kind_e;

typedef enum int {
  CMD_INSPECT,
  CMD_FORCE_HELD,
  CMD_FORCE_RELEASING,
  CMD_FORCE_STALE
} sau_cmd_kind_e;

typedef enum int {
  ARM_PAST,
  ARM_NOW,
  ARM_FIRED_EQUAL,
  ARM_SKIPPED_BY_RELOAD,
  ARM_EQUAL_TO_RELOAD
} sau_arm_kind_e;

typedef enum int {
  REG_ID,
  REG_CONFIG,
  REG_CTRL,
  REG_CMD,
  REG_CMD_STATUS,
  REG_INSPECT0,
  REG_INSPECT1,
  REG_TIME_LO,
  REG_TIME_HI,
  REG_IRQ_STATUS,
  REG_WAIT_LIMIT,
  REG_HOLD_LIMIT,
  REG_EVENT_LEVEL,
  REG_EVENT_LOCK,
  REG_EVENT_WAIT,
  REG_CLASS_EVENTS,
  REG_REFLAGGED,
  REG_CLASS_MAP,
  REG_UNMAPPED
} sau_reg_kind_e;

// ============================================================================
// Collector
// ============================================================================
class sau_coverage;

  localparam int unsigned Latency    = 4;
  localparam int unsigned MeetWindow = 64;

  typedef struct {
    sau_req_t req;
    longint   hs;
  } flight_t;

  typedef struct {
    bit         valid;
    int         requester;
    longint     execute;
    logic [7:0] ticket;
    longint     ack;
  } release_t;

  typedef struct {
    bit         valid;
    longint     ack;
    longint     accept;
    logic [7:0] serving;
    int         grantee;
  } handoff_t;

  typedef struct {
    longint rise;
    longint ack;
  } ack_t;

  // Port traffic
  sau_cycle_in_t   prev_in;
  bit              started;
  longint          reset_release = -1;
  bit              in_reset [NumReq];
  longint          first_after [NumReq];
  longint          valid_since [NumReq];
  flight_t         flight [NumReq][$];
  longint          last_accept [NumReq];
  longint          word_accept [int];

  // Lock view
  logic [7:0]      serving [NumLocks];
  logic [7:0]      next_ticket [NumLocks];
  int              owner [NumLocks];
  longint          bcast_cycle [NumLocks];
  longint          force_done [NumLocks];
  release_t        releases [NumLocks];
  handoff_t        handoffs [NumLocks];
  bit              waiting [NumReq];
  logic [7:0]      wait_lock [NumReq];
  logic [7:0]      wait_ticket [NumReq];

  // Drain handshake
  longint          rise [NumReq];
  ack_t            acks [NumReq][$];

  // Lock-bank events per cycle
  int unsigned     meet [NumBanks][longint];
  longint          meet_done = -1;

  // Time base and armed doorbells
  logic [63:0]     time_next;
  logic [63:0]     time_at [longint];
  bit              pulse_at [longint];
  logic [63:0]     armed [int];

  // APB
  longint          access_start = -1;

  // ==========================================================================
  // Covergroups
  // ==========================================================================
  covergroup atomic_cg with function sample(int op, bit size64, sau_fwd_e source);
    option.per_instance = 1;
    op_cp: coverpoint op {
      bins fetch_add = {OP_FETCH_ADD};
      bins fetch_and = {OP_FETCH_AND};
      bins fetch_or  = {OP_FETCH_OR};
      bins fetch_xor = {OP_FETCH_XOR};
      bins swap      = {OP_SWAP};
      bins cas       = {OP_CAS};
      bins smin      = {OP_SMIN};
      bins smax      = {OP_SMAX};
      bins umin      = {OP_UMIN};
      bins umax      = {OP_UMAX};
    }
    size_cp: coverpoint size64 {
      bins bits32 = {0};
      bins bits64 = {1};
    }
    source_cp: coverpoint source {
      bins execute    = {FWD_EXECUTE};
      bins write_back = {FWD_WRITE_BACK};
      bins written    = {FWD_WRITTEN};
      bins ram        = {FWD_RAM};
    }
    op_size_source: cross op_cp, size_cp, source_cp;
  endgroup

  covergroup cas_cg with function sample(bit size64, bit upper, bit stored);
    option.per_instance = 1;
    half_cp: coverpoint {size64, upper} {
      bins low  = {2'b00};
      bins high = {2'b01};
      bins word = {2'b10};
    }
    stored_cp: coverpoint stored {
      bins kept   = {0};
      bins stored = {1};
    }
    half_stored: cross half_cp, stored_cp;
  endgroup

  covergroup error_cg with function sample(sau_error_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins bad_op     = {ERR_BAD_OP};
      bins mem_range  = {ERR_MEM_RANGE};
      bins misaligned = {ERR_MISALIGNED};
      bins lock_range = {ERR_LOCK_RANGE};
      bins db_range   = {ERR_DB_RANGE};
      bins in_reset   = {ERR_IN_RESET};
    }
  endgroup

  covergroup port_cg with function sample(int unsigned waited, bit after_block, bit after_requester);
    option.per_instance = 1;
    waited_cp: coverpoint waited {
      bins none  = {0};
      bins short = {[1:3]};
      bins long  = {[4:$]};
    }
    block_cp: coverpoint after_block {
      bins first_after = {1};
    }
    requester_cp: coverpoint after_requester {
      bins first_after = {1};
    }
  endgroup

  covergroup take_cg with function sample(sau_take_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins granted        = {TAKE_GRANTED};
      bins upgraded       = {TAKE_UPGRADED};
      bins waiting        = {TAKE_WAITING};
      bins wait_busy      = {TAKE_WAIT_BUSY};
      bins own_lock       = {TAKE_OWN_LOCK};
      bins cancel_pending = {TAKE_CANCEL_PENDING};
    }
  endgroup

  covergroup release_cg with function sample(sau_release_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins ok        = {RELEASE_OK};
      bins not_owner = {RELEASE_NOT_OWNER};
      bins double    = {RELEASE_DOUBLE};
      bins not_held  = {RELEASE_NOT_HELD};
    }
  endgroup

  covergroup cancel_cg with function sample(sau_cancel_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins ok           = {CANCEL_OK};
      bins no_wait      = {CANCEL_NO_WAIT};
      bins race_first   = {CANCEL_RACE_FIRST};
      bins race_second  = {CANCEL_RACE_SECOND};
    }
  endgroup

  covergroup wrap_cg with function sample(int unsigned outstanding, bit wrapped);
    option.per_instance = 1;
    outstanding_cp: coverpoint outstanding {
      bins few  = {[1:10]};
      bins many = {[11:19]};
      bins all  = {20};
    }
    wrapped_cp: coverpoint wrapped {
      bins straight = {0};
      bins wrapped  = {1};
    }
    outstanding_wrapped: cross outstanding_cp, wrapped_cp;
  endgroup

  covergroup skip_cg with function sample(int unsigned skips, bit forced);
    option.per_instance = 1;
    skips_cp: coverpoint skips {
      bins none    = {0};
      bins one     = {1};
      bins two     = {2};
      bins three   = {3};
      bins short   = {[4:9]};
      bins long    = {[10:18]};
      bins maximum = {NumReq - 1};
    }
    cause_cp: coverpoint forced {
      bins completion    = {0};
      bins force_advance = {1};
    }
  endgroup

  covergroup meet_cg with function sample(int unsigned events);
    option.per_instance = 1;
    events_cp: coverpoint events {
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
      bins four  = {4};
      bins more  = {[5:$]};
    }
  endgroup

  covergroup drain_cg with function sample(int unsigned delay, int unsigned covered);
    option.per_instance = 1;
    delay_cp: coverpoint delay {
      bins same_cycle = {0};
      bins short      = {[1:3]};
      bins moderate   = {[4:15]};
      bins long       = {[16:$]};
    }
    covered_cp: coverpoint covered {
      bins one  = {1};
      bins two  = {2};
      bins more = {[3:$]};
    }
  endgroup

  covergroup ignored_ack_cg with function sample(bit ignored);
    option.per_instance = 1;
    ignored_cp: coverpoint ignored {
      bins ignored = {1};
    }
  endgroup

  covergroup command_cg with function sample(sau_cmd_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins inspect        = {CMD_INSPECT};
      bins force_held      = {CMD_FORCE_HELD};
      bins force_releasing = {CMD_FORCE_RELEASING};
      bins force_stale     = {CMD_FORCE_STALE};
    }
  endgroup

  covergroup requester_reset_cg with function sample(bit holding, bit waits, bit mid_atomic, bit queued);
    option.per_instance = 1;
    holding_cp: coverpoint holding {
      bins holding = {1};
    }
    waiting_cp: coverpoint waits {
      bins waiting = {1};
    }
    atomic_cp: coverpoint mid_atomic {
      bins mid_atomic = {1};
    }
    queued_cp: coverpoint queued {
      bins queued_release = {1};
    }
  endgroup

  covergroup block_reset_cg with function sample(int unsigned outstanding, bit held, bit draining);
    option.per_instance = 1;
    outstanding_cp: coverpoint outstanding {
      bins idle    = {0};
      bins some    = {[1:7]};
      bins traffic = {[8:$]};
    }
    held_cp: coverpoint held {
      bins held = {1};
    }
    draining_cp: coverpoint draining {
      bins draining = {1};
    }
  endgroup

  covergroup first_apb_cg with function sample(int unsigned offset, bit write);
    option.per_instance = 1;
    offset_cp: coverpoint offset {
      bins setup_in_r      = {0};
      bins setup_in_r_plus = {1};
    }
    write_cp: coverpoint write {
      bins read  = {0};
      bins write = {1};
    }
    offset_write: cross offset_cp, write_cp;
  endgroup

  covergroup register_cg with function sample(sau_reg_kind_e kind, bit write);
    option.per_instance = 1;
    reg_cp: coverpoint kind {
      bins id           = {REG_ID};
      bins config_reg   = {REG_CONFIG};
      bins ctrl         = {REG_CTRL};
      bins cmd          = {REG_CMD};
      bins cmd_status   = {REG_CMD_STATUS};
      bins inspect0     = {REG_INSPECT0};
      bins inspect1     = {REG_INSPECT1};
      bins time_lo      = {REG_TIME_LO};
      bins time_hi      = {REG_TIME_HI};
      bins irq_status   = {REG_IRQ_STATUS};
      bins wait_limit   = {REG_WAIT_LIMIT};
      bins hold_limit   = {REG_HOLD_LIMIT};
      bins event_level  = {REG_EVENT_LEVEL};
      bins event_lock   = {REG_EVENT_LOCK};
      bins event_wait   = {REG_EVENT_WAIT};
      bins class_events = {REG_CLASS_EVENTS};
      bins reflagged    = {REG_REFLAGGED};
      bins class_map    = {REG_CLASS_MAP};
      bins unmapped     = {REG_UNMAPPED};
    }
    write_cp: coverpoint write {
      bins read  = {0};
      bins write = {1};
    }
    reg_write: cross reg_cp, write_cp;
  endgroup

  covergroup event_level_cg with function sample(int unsigned level);
    option.per_instance = 1;
    level_cp: coverpoint level {
      bins empty   = {0};
      bins partial = {[1:15]};
      bins full    = {16};
    }
  endgroup

  covergroup event_kind_cg with function sample(bit hold);
    option.per_instance = 1;
    kind_cp: coverpoint hold {
      bins wait_event = {0};
      bins hold_event = {1};
    }
  endgroup

  covergroup doorbell_cg with function sample(int op, bit refused);
    option.per_instance = 1;
    op_cp: coverpoint op {
      bins ring    = {OP_DB_RING};
      bins arm     = {OP_DB_ARM};
      bins disarm  = {OP_DB_DISARM};
      bins claim   = {OP_DB_CLAIM};
      bins enable  = {OP_DB_ENABLE};
    }
    refused_cp: coverpoint refused {
      bins done     = {0};
      bins in_reset = {1};
    }
    op_refused: cross op_cp, refused_cp;
  endgroup

  covergroup timed_cg with function sample(sau_arm_kind_e kind);
    option.per_instance = 1;
    kind_cp: coverpoint kind {
      bins past              = {ARM_PAST};
      bins now               = {ARM_NOW};
      bins fired_equal       = {ARM_FIRED_EQUAL};
      bins skipped_by_reload = {ARM_SKIPPED_BY_RELOAD};
      bins equal_to_reload   = {ARM_EQUAL_TO_RELOAD};
    }
  endgroup

  covergroup starve_cg with function sample(bit flagged);
    option.per_instance = 1;
    flag_cp: coverpoint flagged {
      bins flagged = {1};
    }
  endgroup

  function new();
    atomic_cg          = new();
    cas_cg             = new();
    error_cg           = new();
    port_cg            = new();
    take_cg            = new();
    release_cg         = new();
    cancel_cg          = new();
    wrap_cg            = new();
    skip_cg            = new();
    meet_cg            = new();
    drain_cg           = new();
    ignored_ack_cg     = new();
    command_cg         = new();
    requester_reset_cg = new();
    block_reset_cg     = new();
    first_apb_cg       = new();
    register_cg        = new();
    event_level_cg     = new();
    event_kind_cg      = new();
    doorbell_cg        = new();
    timed_cg           = new();
    starve_cg          = new();
    clear();
  endfunction

  // After a block reset every lock is free at ticket zero
  function void clear();
    foreach (flight[r]) flight[r].delete();
    foreach (last_accept[r]) last_accept[r] = -1;
    foreach (valid_since[r]) valid_since[r] = -1;
    foreach (first_after[r]) first_after[r] = -1;
    foreach (in_reset[r]) in_reset[r] = 1;
    foreach (waiting[r]) waiting[r] = 0;
    foreach (rise[r]) rise[r] = -1;
    foreach (acks[r]) acks[r].delete();
    word_accept.delete();
    foreach (serving[l]) begin
      serving[l]          = '0;
      next_ticket[l]      = '0;
      owner[l]            = -1;
      bcast_cycle[l]      = -1;
      force_done[l]       = -1;
      releases[l].valid   = 0;
      handoffs[l].valid   = 0;
    end
    armed.delete();
    time_next    = '0;
    access_start = -1;
  endfunction

  // ==========================================================================
  // Per-cycle sampling
  // ==========================================================================
  function void sample(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
    bit prev_rst_n = started ? prev_in.rst_n : 1'b0;

    if (in.rst_n !== 1'b1) begin
      if (prev_rst_n) sample_block_reset();
      clear();
      time_at[cycle] = '0;
      prev_in  = in;
      started  = 1;
      return;
    end
    if (!prev_rst_n) reset_release = cycle;

    time_at[cycle] = time_next;
    if (in.frame_pulse) time_next = {time_next[63:23] + 41'd1, 23'd0};
    else time_next = time_next + 64'd1;
    pulse_at[cycle] = in.frame_pulse;
    doorbell_timeline(cycle - 3);

    requester_resets(cycle);
    handshakes(cycle, in, out);
    broadcasts(cycle, out);
    drain(cycle, in, out);
    for (int r = 0; r < NumReq; r++) begin
      if (out.rsp_valid[r] === 1'b1 && !in_reset[r] && flight[r].size() > 0) response(cycle, r, out.rsp[r]);
    end
    apb(cycle, in, out);
    if (out.starve === 1'b1) starve_cg.sample(1'b1);
    finish_meet(cycle - MeetWindow);

    time_at.delete(cycle - 16);
    pulse_at.delete(cycle - 16);
    prev_in = in;
  endfunction

  // ==========================================================================
  // Resets
  // ==========================================================================
  function void sample_block_reset();
    int unsigned outstanding = 0;
    bit          held = 0;
    foreach (flight[r]) outstanding += flight[r].size();
    foreach (owner[l]) if (owner[l] >= 0) held = 1;
    block_reset_cg.sample(outstanding, held, rise_any());
  endfunction

  function bit rise_any();
    foreach (rise[r]) if (rise[r] >= 0) return 1;
    return 0;
  endfunction

  // A requester is in reset in the cycle after its reset input was low
  function void requester_resets(longint cycle);
    for (int r = 0; r < NumReq; r++) begin
      bit now = cycle == reset_release || prev_in.req_rst_n[r] !== 1'b1;
      if (now && !in_reset[r]) enter_reset(r);
      if (!now && in_reset[r]) first_after[r] = cycle;
      in_reset[r] = now;
    end
  endfunction

  function void enter_reset(int r);
    bit holding = 0;
    bit queued  = 0;
    bit atomic  = 0;
    foreach (owner[l]) if (owner[l] == r) holding = 1;
    foreach (releases[l]) if (releases[l].valid && releases[l].requester == r) queued = 1;
    for (int i = 0; i < flight[r].size(); i++) if (flight[r][i].req.op <= OP_UMAX) atomic = 1;
    requester_reset_cg.sample(holding, waiting[r], atomic, queued);

    flight[r].delete();
    waiting[r] = 0;
    if (r < NumCores) begin
      for (int index = 0; index < DoorbellCount; index++) armed.delete(r * DoorbellCount + index);
    end
  endfunction

  // ==========================================================================
  // Request ports
  // ==========================================================================
  function void handshakes(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
    flight_t entry;
    for (int r = 0; r < NumReq; r++) begin
      if (in.req_valid[r] !== 1'b1 || in_reset[r]) begin
        valid_since[r] = -1;
        continue;
      end
      if (valid_since[r] < 0) valid_since[r] = cycle;
      if (out.req_ready[r] === 1'b1) begin
        entry.req = in.req[r];
        entry.hs  = cycle;
        flight[r].push_back(entry);
        port_cg.sample(int'(cycle - valid_since[r]), cycle == reset_release + 1,
                       cycle == first_after[r] && cycle != reset_release + 1);
        valid_since[r] = -1;
      end
    end
  endfunction

  function void response(longint cycle, int r, sau_rsp_t rsp);
    flight_t entry  = flight[r].pop_front();
    longint  accept = cycle - Latency;
    longint  head   = entry.hs + 1;
    sau_op_e op     = entry.req.op;

    if (last_accept[r] + 1 > head) head = last_accept[r] + 1;
    last_accept[r] = accept;

    case (rsp.status)
      ST_BAD_OP:     begin error_cg.sample(ERR_BAD_OP); return; end
      ST_MISALIGNED: begin error_cg.sample(ERR_MISALIGNED); return; end
      ST_RANGE: begin
        if (op <= OP_UMAX) error_cg.sample(ERR_MEM_RANGE);
        else if (op inside {OP_TAKE, OP_RELEASE, OP_CANCEL}) error_cg.sample(ERR_LOCK_RANGE);
        else error_cg.sample(ERR_DB_RANGE);
        return;
      end
      ST_IN_RESET: error_cg.sample(ERR_IN_RESET);
      default: ;
    endcase

    if (op <= OP_UMAX) atomic(accept, entry.req, rsp);
    else if (op inside {OP_TAKE, OP_RELEASE, OP_CANCEL}) begin
      add_meet(int'(entry.req.addr[1:0]), head, accept);
      case (op)
        OP_TAKE:    take(cycle, accept, r, entry.req.addr[7:0], rsp);
        OP_RELEASE: release_done(accept, r, entry.req.addr[7:0], rsp);
        default:    cancel_done(head, accept, r, entry.req.addr[7:0], rsp);
      endcase
    end else begin
      doorbell(accept + 1, entry.req, rsp);
    end
  endfunction

  // ==========================================================================
  // Memory
  // ==========================================================================
  // The distance to the previous operation on the word picks the stage that
  // supplies its operand.
  function void atomic(longint accept, sau_req_t req, sau_rsp_t rsp);
    int       word = int'(req.addr[14:3]);
    sau_fwd_e source = FWD_RAM;
    if (word_accept.exists(word)) begin
      case (accept - word_accept[word])
        1:       source = FWD_EXECUTE;
        2:       source = FWD_WRITE_BACK;
        3:       source = FWD_WRITTEN;
        default: source = FWD_RAM;
      endcase
    end
    word_accept[word] = accept;
    atomic_cg.sample(int'(req.op), req.size64, source);

    if (req.op == OP_CAS) begin
      logic [63:0] compare = req.size64 ? req.cmp : {32'd0, req.cmp[31:0]};
      cas_cg.sample(req.size64, req.addr[2] && !req.size64, rsp.data === compare);
    end
  endfunction

  // ==========================================================================
  // Locks
  // ==========================================================================
  function void take(longint cycle, longint accept, int r, logic [7:0] lock, sau_rsp_t rsp);
    logic [7:0]  ticket = rsp.data[7:0];
    int unsigned outstanding;

    case (rsp.status)
      ST_WAIT_BUSY:      begin take_cg.sample(TAKE_WAIT_BUSY); return; end
      ST_OWN_LOCK:       begin take_cg.sample(TAKE_OWN_LOCK); return; end
      ST_CANCEL_PENDING: begin take_cg.sample(TAKE_CANCEL_PENDING); return; end
      ST_OK: ;
      default: return;
    endcase

    next_ticket[lock] = ticket + 8'd1;
    outstanding = int'(8'(ticket - serving[lock])) + 1;
    wrap_cg.sample(outstanding, ticket < serving[lock]);

    if (rsp.data[TakeGrantedBit] !== 1'b1) begin
      take_cg.sample(TAKE_WAITING);
      waiting[r]     = 1;
      wait_lock[r]   = lock;
      wait_ticket[r] = ticket;
    end else begin
      bit upgraded = bcast_cycle[lock] > accept + 1 && serving[lock] == ticket;
      take_cg.sample(upgraded ? TAKE_UPGRADED : TAKE_GRANTED);
      owner[lock] = r;
    end
  endfunction

  function void release_done(longint accept, int r, logic [7:0] lock, sau_rsp_t rsp);
    case (rsp.status)
      ST_OK: begin
        release_cg.sample(RELEASE_OK);
        releases[lock].valid     = 1;
        releases[lock].requester = r;
        releases[lock].execute   = accept + 1;
        releases[lock].ticket    = serving[lock];
        releases[lock].ack       = -1;
        for (int i = 0; i < acks[r].size(); i++) begin
          if (releases[lock].ack < 0 && acks[r][i].rise >= accept + 3) releases[lock].ack = acks[r][i].ack;
        end
      end
      ST_NOT_OWNER: release_cg.sample(RELEASE_NOT_OWNER);
      ST_NOT_HELD: begin
        if (releases[lock].valid && releases[lock].requester == r) release_cg.sample(RELEASE_DOUBLE);
        else release_cg.sample(RELEASE_NOT_HELD);
      end
      default: ;
    endcase
  endfunction

  // A cancel races the hand-off when it and the completion that would grant
  // its ticket are offered to the bank in one cycle.
  function void cancel_done(longint head, longint accept, int r, logic [7:0] lock, sau_rsp_t rsp);
    if (rsp.status == ST_OK) begin
      release_t pending = releases[lock];
      cancel_cg.sample(CANCEL_OK);
      if (pending.valid && pending.ack >= 0 && rsp.data[7:0] == pending.ticket + 8'd1 &&
          pending.ack + 1 <= accept) begin
        cancel_cg.sample(CANCEL_RACE_FIRST);
      end
      if (waiting[r] && wait_lock[r] == lock) waiting[r] = 0;
    end else if (rsp.status == ST_NO_WAIT) begin
      handoff_t last = handoffs[lock];
      longint   start = head;
      cancel_cg.sample(CANCEL_NO_WAIT);
      if (last.valid && last.ack >= 0 && last.grantee == r) begin
        if (last.ack + 1 > start) start = last.ack + 1;
        if (start <= last.accept && last.accept < accept) cancel_cg.sample(CANCEL_RACE_SECOND);
      end
    end
  endfunction

  // Every advance that acts broadcasts its final serving value, so the
  // distance to the previous one counts the skipped tickets.
  function void broadcasts(longint cycle, sau_cycle_out_t out);
    for (int b = 0; b < NumBanks; b++) begin
      logic [7:0]  lock;
      logic [7:0]  value;
      int unsigned skips;
      bit          forced;
      longint      accept;
      if (out.bcast[b].valid !== 1'b1) continue;
      lock  = out.bcast[b].lock;
      value = out.bcast[b].serving;
      skips = int'(8'(value - serving[lock] - 8'd1));
      forced = force_done[lock] >= 0 && force_done[lock] == cycle - 1 - longint'(skips);
      skip_cg.sample(skips, forced);
      accept = cycle - 3 - longint'(skips);

      if (!forced && releases[lock].valid && releases[lock].ack >= 0) begin
        add_meet(b, releases[lock].ack + 1, accept);
      end
      handoffs[lock].valid   = 1;
      handoffs[lock].ack     = forced ? -1 : releases[lock].ack;
      handoffs[lock].accept  = accept;
      handoffs[lock].serving = value;
      handoffs[lock].grantee = -1;
      releases[lock].valid   = 0;
      force_done[lock]       = -1;
      serving[lock]          = value;
      bcast_cycle[lock]      = cycle;
      owner[lock]            = -1;

      for (int r = 0; r < NumReq; r++) begin
        if (waiting[r] && wait_lock[r] == lock && wait_ticket[r] == value) begin
          waiting[r]             = 0;
          owner[lock]            = r;
          handoffs[lock].grantee = r;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Drain handshake
  // ==========================================================================
  function void drain(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
    ack_t record;
    for (int r = 0; r < NumReq; r++) begin
      bit request = out.drain_req[r] === 1'b1;
      if (request && rise[r] < 0) rise[r] = cycle;
      if (!request) rise[r] = -1;
      if (in.drain_ack[r] !== 1'b1) continue;
      if (!request) begin
        ignored_ack_cg.sample(1'b1);
        continue;
      end

      record.rise = rise[r];
      record.ack  = cycle;
      acks[r].push_back(record);
      if (acks[r].size() > 8) void'(acks[r].pop_front());
      begin
        int unsigned covered = 0;
        foreach (releases[l]) begin
          if (releases[l].valid && releases[l].requester == r && releases[l].ack < 0 &&
              releases[l].execute + 2 <= rise[r]) begin
            releases[l].ack = cycle;
            covered++;
          end
        end
        drain_cg.sample(int'(cycle - rise[r]), covered);
      end
    end
  endfunction

  // ==========================================================================
  // Events offered to one lock bank
  // ==========================================================================
  function void add_meet(int bank, longint first, longint last);
    if (first <= meet_done) first = meet_done + 1;
    for (longint c = first; c <= last; c++) begin
      if (meet[bank].exists(c)) meet[bank][c]++;
      else meet[bank][c] = 1;
    end
  endfunction

  function void finish_meet(longint upto);
    for (int b = 0; b < NumBanks; b++) begin
      longint c;
      while (meet[b].first(c) && c <= upto) begin
        meet_cg.sample(meet[b][c]);
        meet[b].delete(c);
      end
    end
    if (upto > meet_done) meet_done = upto;
  endfunction

  // ==========================================================================
  // Doorbells and time base
  // ==========================================================================
  function void doorbell(longint execute, sau_req_t req, sau_rsp_t rsp);
    int key = int'(req.addr[8:5]) * DoorbellCount + int'(req.addr[4:0]);
    if (req.op == OP_TIME_READ) return;
    doorbell_cg.sample(int'(req.op), rsp.status == ST_IN_RESET);
    if (rsp.status != ST_OK || !time_at.exists(execute)) return;

    case (req.op)
      OP_DB_ARM: begin
        if (req.data < time_at[execute]) timed_cg.sample(ARM_PAST);
        else if (req.data == time_at[execute]) timed_cg.sample(ARM_NOW);
        else armed[key] = req.data;
      end
      OP_DB_DISARM: armed.delete(key);
      default: ;
    endcase
  endfunction

  // Armed compares are followed three cycles behind, once their arm has
  // been answered.
  function void doorbell_timeline(longint at);
    int fired [$];
    if (!time_at.exists(at) || !time_at.exists(at - 1) || !pulse_at.exists(at - 1)) return;
    foreach (armed[key]) begin
      logic [63:0] value = armed[key];
      if (value == time_at[at]) begin
        timed_cg.sample(pulse_at[at - 1] ? ARM_EQUAL_TO_RELOAD : ARM_FIRED_EQUAL);
        fired.push_back(key);
      end else if (pulse_at[at - 1] && value[63:23] == time_at[at - 1][63:23]) begin
        timed_cg.sample(ARM_SKIPPED_BY_RELOAD);
        fired.push_back(key);
      end
    end
    foreach (fired[i]) armed.delete(fired[i]);
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  function void apb(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
    sau_reg_kind_e kind;
    if (!(in.psel && in.penable)) begin
      access_start = -1;
      return;
    end
    if (access_start < 0) begin
      access_start = cycle;
      if (cycle - 1 - reset_release <= 1) first_apb_cg.sample(int'(cycle - 1 - reset_release), in.pwrite);
    end
    if (out.pready !== 1'b1) return;

    kind = register_kind(in.paddr);
    register_cg.sample(kind, in.pwrite);
    if (!in.pwrite && kind == REG_EVENT_LEVEL) event_level_cg.sample(out.prdata);
    if (!in.pwrite && kind == REG_EVENT_LOCK && out.prdata != '0) event_kind_cg.sample(out.prdata[24]);
    if (in.pwrite && kind == REG_CMD) command(cycle, in.pwdata, out.pslverr === 1'b1);
    access_start = -1;
  endfunction

  function void command(longint cycle, logic [31:0] value, bit refused);
    logic [7:0] lock = value[7:0];
    add_meet(int'(lock[1:0]), access_start + 1, cycle - 2);
    if (!value[16]) command_cg.sample(CMD_INSPECT);
    else if (refused) command_cg.sample(CMD_FORCE_STALE);
    else begin
      command_cg.sample(releases[lock].valid ? CMD_FORCE_RELEASING : CMD_FORCE_HELD);
      force_done[lock] = cycle;
    end
  endfunction

  function sau_reg_kind_e register_kind(logic [11:0] addr);
    case (addr & 12'hffc)
      RegId:        return REG_ID;
      RegConfig:    return REG_CONFIG;
      RegCtrl:      return REG_CTRL;
      RegCmd:       return REG_CMD;
      RegCmdStatus: return REG_CMD_STATUS;
      RegInspect0:  return REG_INSPECT0;
      RegInspect1:  return REG_INSPECT1;
      RegTimeLo:    return REG_TIME_LO;
      RegTimeHi:    return REG_TIME_HI;
      RegIrqStatus: return REG_IRQ_STATUS;
      RegEventLevel: return REG_EVENT_LEVEL;
      RegEventLock: return REG_EVENT_LOCK;
      RegEventWait: return REG_EVENT_WAIT;
      RegReflagged: return REG_REFLAGGED;
      default: ;
    endcase
    if (addr >= RegWaitLimit && addr < RegWaitLimit + 12'h10) return REG_WAIT_LIMIT;
    if (addr >= RegHoldLimit && addr < RegHoldLimit + 12'h10) return REG_HOLD_LIMIT;
    if (addr >= RegClassEvent && addr < RegClassEvent + 12'h10) return REG_CLASS_EVENTS;
    if (addr >= RegClassMap && addr < RegClassMap + 12'h40) return REG_CLASS_MAP;
    return REG_UNMAPPED;
  endfunction

  // ==========================================================================
  // Summary
  // ==========================================================================
  // The simulator of record reports coverage per group. Verilator returns
  // zero here, and its bins are read from the coverage data file instead.
  function void report();
    $display("coverage: atomic %0.1f, take %0.1f, release %0.1f, cancel %0.1f, wrap %0.1f, skip %0.1f, meet %0.1f",
             atomic_cg.get_coverage(), take_cg.get_coverage(), release_cg.get_coverage(),
             cancel_cg.get_coverage(), wrap_cg.get_coverage(), skip_cg.get_coverage(),
             meet_cg.get_coverage());
    $display("coverage: drain %0.1f, command %0.1f, requester reset %0.1f, block reset %0.1f, first APB %0.1f, registers %0.1f",
             drain_cg.get_coverage(), command_cg.get_coverage(), requester_reset_cg.get_coverage(),
             block_reset_cg.get_coverage(), first_apb_cg.get_coverage(), register_cg.get_coverage());
    $display("coverage: doorbell %0.1f, timed %0.1f, event level %0.1f, event kind %0.1f, errors %0.1f, CAS %0.1f, ports %0.1f",
             doorbell_cg.get_coverage(), timed_cg.get_coverage(), event_level_cg.get_coverage(), event_kind_cg.get_coverage(),
             error_cg.get_coverage(), cas_cg.get_coverage(), port_cg.get_coverage());
  endfunction

endclass
