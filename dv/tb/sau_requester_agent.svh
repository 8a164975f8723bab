// ============================================================================
// sau_requester_agent.svh
// DSP-core and accelerator request agents
// ============================================================================

typedef struct {
  logic [7:0]  lock;
  logic [7:0]  ticket;
  longint      since;
  int unsigned hold;
} sau_hold_t;

class sau_requester_agent;

  int unsigned        port;
  sau_knobs           knobs;
  sau_shared          shared;
  sau_scoreboard      sb;
  mailbox #(sau_item) directed = new();
  bit                 random_on;

  // Requests
  sau_item            pending;
  sau_item            inflight [$];
  longint unsigned    accepted;
  longint unsigned    answered;
  longint unsigned    killed_after_accept;

  // Lock program state
  sau_hold_t          held [$];
  bit                 waiting;
  logic [7:0]         wait_lock;
  logic [7:0]         wait_ticket;
  longint             wait_since;
  int unsigned        wait_patience;

  // Reset view and last known response data
  bit                 in_reset;
  logic [63:0]        last_data = '0;

  // Drive values of the next cycle
  bit                 drive_valid;
  sau_req_t           drive_req;

  function new(int unsigned port, sau_shared shared, sau_scoreboard sb);
    this.port   = port;
    this.shared = shared;
    this.sb     = sb;
    knobs       = new();
    drive_req   = '0;
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  function void observe(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
    sau_item item;

    // Handshake
    if (in.req_valid[port] === 1'b1 && out.req_ready[port] === 1'b1 && pending != null) begin
      pending.hs_cycle = cycle;
      inflight.push_back(pending);
      pending = null;
      accepted++;
    end

    // Response, matched in program order
    if (out.rsp_valid[port] === 1'b1 && !in_reset) begin
      if (inflight.size() == 0) begin
        sb.fail($sformatf("cycle %0d port rsp_valid_o[%0d]: response with no request outstanding",
                          cycle, port));
      end else begin
        item           = inflight.pop_front();
        item.rsp       = out.rsp[port];
        item.rsp_cycle = cycle;
        item.done      = 1;
        answered++;
        sb.check(cycle - item.hs_cycle >= 64'sd5,
                 $sformatf("cycle %0d port rsp_o[%0d]: answered %0d cycles after its handshake, expected at least 5",
                           cycle, port, cycle - item.hs_cycle));
        absorb(item, cycle);
      end
    end

    // Grant of a waiting take
    if (waiting && cycle > wait_since) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (out.bcast[b].valid === 1'b1 && out.bcast[b].lock == wait_lock &&
            out.bcast[b].serving == wait_ticket) begin
          add_held(wait_lock, wait_ticket, cycle);
          waiting = 0;
        end
      end
    end

    observe_extra(cycle, in, out);
  endfunction

  virtual function void observe_extra(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
  endfunction

  // Program state from a response
  function void absorb(sau_item item, longint cycle);
    logic [7:0] lock = item.lock();
    if (!$isunknown(item.rsp.data)) last_data = item.rsp.data;
    case (item.req.op)
      OP_TAKE: begin
        if (item.rsp.status == ST_OK) begin
          if (item.rsp.data[TakeGrantedBit]) begin
            add_held(lock, item.rsp.data[7:0], cycle);
          end else begin
            waiting       = 1;
            wait_lock     = lock;
            wait_ticket   = item.rsp.data[7:0];
            wait_since    = cycle;
            wait_patience = $urandom_range(knobs.patience_max, knobs.patience_min);
            if ($urandom_range(99) < knobs.cancel_pct) wait_patience = wait_patience / 8;
          end
        end
      end
      OP_RELEASE: begin
        for (int i = held.size() - 1; i >= 0; i--) begin
          if (held[i].lock == lock) held.delete(i);
        end
      end
      OP_CANCEL: begin
        if (waiting && wait_lock == lock) waiting = 0;
      end
      default: ;
    endcase
  endfunction

  function void add_held(logic [7:0] lock, logic [7:0] ticket, longint cycle);
    sau_hold_t hold;
    hold.lock   = lock;
    hold.ticket = ticket;
    hold.since  = cycle;
    hold.hold   = $urandom_range(knobs.hold_max, knobs.hold_min);
    held.push_back(hold);
  endfunction

  // ==========================================================================
  // Resets
  // ==========================================================================
  function void kill_all();
    if (pending != null) begin
      pending.killed = 1;
      pending.done   = 1;
      pending        = null;
    end
    foreach (inflight[i]) begin
      inflight[i].killed = 1;
      inflight[i].done   = 1;
    end
    killed_after_accept += inflight.size();
    inflight.delete();
    held.delete();
    waiting = 0;
  endfunction

  // Locks this requester may still own after its reset go to the supervisor
  function void abandon();
    logic [7:0] locks [$];
    sau_abandon_t entry;
    foreach (held[i]) locks.push_back(held[i].lock);
    if (waiting) locks.push_back(wait_lock);
    foreach (inflight[i]) if (inflight[i].is_lock()) locks.push_back(inflight[i].lock());
    locks = locks.unique();
    foreach (locks[i]) begin
      entry.lock      = locks[i];
      entry.requester = port;
      shared.recovering[locks[i]] = 1;
      void'(shared.abandoned.try_put(entry));
    end
  endfunction

  // ==========================================================================
  // Next-cycle decision
  // ==========================================================================
  // The port is driven only when neither reset is asserted in the next cycle
  // and the requester was not in reset in this one, because ready stays low
  // for one cycle after req_rst_ni rises.
  function void plan(longint next_cycle, bit next_rst_n, bit next_req_rst_n, bit cur_req_rst_n);
    sau_item item;

    if (!next_rst_n) begin
      kill_all();
      in_reset    = 0;
      drive_valid = 0;
      return;
    end
    if (!next_req_rst_n) begin
      if (!in_reset) begin
        abandon();
        kill_all();
      end
      in_reset    = 1;
      drive_valid = 0;
      return;
    end
    if (!cur_req_rst_n) begin
      in_reset    = 1;
      drive_valid = 0;
      return;
    end
    in_reset = 0;

    if (pending == null) begin
      if (directed.try_get(item) != 0) begin
        pending = item;
      end else if (random_on && inflight.size() < knobs.max_inflight &&
                   $urandom_range(99) >= knobs.gap_pct) begin
        pending = make_random(next_cycle);
      end
      if (pending != null) begin
        pending.port        = port;
        pending.issue_cycle = next_cycle;
      end
    end

    drive_valid = pending != null;
    drive_req   = (pending != null) ? pending.req : idle_request();
  endfunction

  function sau_req_t idle_request();
    sau_req_t req = '0;
    return req;
  endfunction

  // ==========================================================================
  // Random program
  // ==========================================================================
  function sau_item make_random(longint cycle);
    sau_item item;
    int unsigned total = knobs.weight_atomic + knobs.weight_lock + knobs.weight_db +
                         knobs.weight_error + knobs.weight_time;
    int unsigned roll;
    if (total == 0) return null;
    roll = $urandom_range(total - 1);

    if (roll < knobs.weight_atomic) return make_atomic();
    roll -= knobs.weight_atomic;
    if (roll < knobs.weight_lock) begin
      item = make_lock(cycle);
      return (item != null) ? item : make_atomic();
    end
    roll -= knobs.weight_lock;
    if (roll < knobs.weight_db) return make_doorbell();
    roll -= knobs.weight_db;
    if (roll < knobs.weight_error) return make_error();
    item = new(OP_TIME_READ, 1'b0, 16'($urandom()));
    return item;
  endfunction

  // Operand values with the sign and width corners
  function logic [63:0] random_data();
    case ($urandom_range(5))
      0:       return 64'($urandom_range(15));
      1:       return '1;
      2:       return {1'b1, 63'($urandom_range(3))};
      3:       return {{32{1'b0}}, $urandom()};
      4:       return {{32{1'b1}}, $urandom()};
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  function sau_item make_atomic();
    sau_item        item;
    sau_op_e        op;
    logic           size64;
    logic [11:0]    word;
    logic [15:0]    addr;
    logic [63:0]    cmp;

    op     = sau_op_e'($urandom_range(9));
    size64 = 1'($urandom_range(1));
    if ($urandom_range(99) < knobs.hot_pct) word = 12'(knobs.word_base + $urandom_range(knobs.hot_words - 1));
    else word = 12'($urandom() % NumWords);
    addr = size64 ? {1'b0, word, 3'b000} : {1'b0, word, 1'($urandom()), 2'b00};
    case ($urandom_range(3))
      0:       cmp = last_data;
      1:       cmp = {32'd0, last_data[31:0]};
      default: cmp = random_data();
    endcase
    item = new(op, size64, addr, random_data(), cmp);
    return item;
  endfunction

  function bit lock_busy();
    if (pending != null && pending.is_lock()) return 1;
    foreach (inflight[i]) if (inflight[i].is_lock()) return 1;
    return 0;
  endfunction

  function bit holds(logic [7:0] lock);
    foreach (held[i]) if (held[i].lock == lock) return 1;
    return 0;
  endfunction

  // Pick a lock of the pool that is neither held here nor under recovery
  function int pick_lock();
    logic [7:0] lock;
    for (int attempt = 0; attempt < 4; attempt++) begin
      lock = 8'(knobs.lock_base + $urandom_range(knobs.lock_pool - 1));
      if (!shared.recovering[lock] && !holds(lock) && !(waiting && wait_lock == lock)) return int'(lock);
    end
    return -1;
  endfunction

  function sau_item make_lock(longint cycle);
    int lock;
    if (lock_busy()) return null;

    // Release a lock held long enough
    foreach (held[i]) begin
      if (cycle - held[i].since >= longint'(held[i].hold)) begin
        return lock_item(OP_RELEASE, held[i].lock);
      end
    end

    // Give up a long wait
    if (waiting && cycle - wait_since >= longint'(wait_patience)) return lock_item(OP_CANCEL, wait_lock);

    // Take, sometimes while already holding one lock
    if (!waiting && (held.size() == 0 || (held.size() == 1 && $urandom_range(9) == 0))) begin
      lock = pick_lock();
      if (lock >= 0) return lock_item(OP_TAKE, 8'(lock));
    end
    return null;
  endfunction

  function sau_item lock_item(sau_op_e op, logic [7:0] lock);
    sau_item item = new(op, $urandom_range(1) != 0, {8'd0, lock}, random_data(), random_data());
    return item;
  endfunction

  function logic [15:0] doorbell_addr(int unsigned core, int unsigned index);
    return {7'd0, 4'(core), 5'(index)};
  endfunction

  virtual function sau_item make_doorbell();
    return doorbell_for($urandom_range(NumCores - 1));
  endfunction

  // Doorbell operation on one core, arm times near the present
  function sau_item doorbell_for(int unsigned core);
    sau_item     item;
    int unsigned index = $urandom_range(DoorbellCount - 1);
    logic [63:0] when;
    case ($urandom_range(9))
      0, 1, 2: item = new(OP_DB_RING, 1'b0, doorbell_addr(core, index));
      3, 4: begin
        when = shared.time_guess + 64'($urandom_range(300));
        if ($urandom_range(7) == 0) when = shared.time_guess - 64'($urandom_range(50));
        item = new(OP_DB_ARM, 1'b0, doorbell_addr(core, index), when);
      end
      5:    item = new(OP_DB_DISARM, 1'b0, doorbell_addr(core, index));
      6:    item = new(OP_DB_ENABLE, 1'b0, doorbell_addr(core, index),
                       $urandom_range(3) != 0 ? 64'hffff_ffff : {32'd0, $urandom()});
      7:    item = new(OP_DB_CLAIM, 1'b0, doorbell_addr(core, index));
      default: item = new(OP_TIME_READ, 1'b0, 16'($urandom()));
    endcase
    return item;
  endfunction

  function bit claim_busy();
    if (pending != null && pending.req.op == OP_DB_CLAIM) return 1;
    foreach (inflight[i]) if (inflight[i].req.op == OP_DB_CLAIM) return 1;
    return 0;
  endfunction

  // Requests that the specification refuses
  function sau_item make_error();
    sau_item    item;
    int         lock;
    logic [4:0] bad_ops [$] = '{5'h0a, 5'h0b, 5'h0c, 5'h0d, 5'h0e, 5'h0f,
                                5'h13, 5'h14, 5'h15, 5'h16, 5'h17, 5'h1e, 5'h1f};
    case ($urandom_range(8))
      0: item = new(sau_op_e'(bad_ops[$urandom_range(bad_ops.size() - 1)]), $urandom_range(1) != 0,
                    16'($urandom()));
      1: item = new(sau_op_e'($urandom_range(9)), $urandom_range(1) != 0, {1'b1, 15'($urandom())});
      2: item = new(sau_op_e'($urandom_range(9)), 1'b1,
                    {1'b0, 12'($urandom()), 3'($urandom_range(7, 1))});
      3: item = new(sau_op_e'($urandom_range(9)), 1'b0,
                    {1'b0, 13'($urandom()), 2'($urandom_range(3, 1))});
      4: item = new(sau_op_e'($urandom_range(32'h12, 32'h10)), 1'b0,
                    {8'($urandom_range(255, 1)), 8'($urandom())});
      5: item = new(sau_op_e'($urandom_range(32'h1c, 32'h18)), 1'b0,
                    {7'($urandom_range(127, 1)), 9'($urandom())});
      6: begin
        lock = pick_lock();
        if (!lock_busy() && lock >= 0) item = lock_item(OP_RELEASE, 8'(lock));
      end
      7: begin
        if (!lock_busy() && !waiting) begin
          lock = pick_lock();
          if (lock >= 0) item = lock_item(OP_CANCEL, 8'(lock));
        end
      end
      default: begin
        if (!lock_busy() && held.size() > 0) item = lock_item(OP_TAKE, held[0].lock);
        else if (!lock_busy() && waiting) item = lock_item(OP_TAKE, wait_lock);
      end
    endcase
    if (item == null) item = new(sau_op_e'(5'h1f), 1'b0, 16'($urandom()));
    return item;
  endfunction

endclass

// ============================================================================
// DSP-core agent
// ============================================================================
// A core claims its own doorbells while its interrupt is high and works on
// its own doorbells more often than on those of other cores.
class sau_core_agent extends sau_requester_agent;

  bit irq_seen;

  function new(int unsigned port, sau_shared shared, sau_scoreboard sb);
    super.new(port, shared, sb);
  endfunction

  function void observe_extra(longint cycle, sau_cycle_in_t in, sau_cycle_out_t out);
    irq_seen = out.db_irq[port] === 1'b1;
  endfunction

  function sau_item make_doorbell();
    sau_item item;
    if (irq_seen && !claim_busy()) begin
      item = new(OP_DB_CLAIM, 1'b0, doorbell_addr(port, 0));
      return item;
    end
    return doorbell_for($urandom_range(1) == 1 ? port : $urandom_range(NumCores - 1));
  endfunction

endclass

// ============================================================================
// Accelerator agent
// ============================================================================
// An accelerator owns no doorbells. It rings and arms those of the cores and
// leans towards atomics.
class sau_accel_agent extends sau_requester_agent;

  function new(int unsigned port, sau_shared shared, sau_scoreboard sb);
    super.new(port, shared, sb);
    knobs.weight_atomic = 60;
    knobs.weight_lock   = 20;
    knobs.weight_db     = 6;
    knobs.weight_error  = 4;
    knobs.weight_time   = 1;
  endfunction

  function sau_item make_doorbell();
    sau_item item = doorbell_for($urandom_range(NumCores - 1));
    if (item.req.op inside {OP_DB_CLAIM, OP_DB_ENABLE}) begin
      item.req.op = OP_DB_RING;
      item.req.data = '0;
    end
    return item;
  endfunction

endclass
