// ============================================================================
// drain_bench.sv
// Drain unit stimulus, reference model and checks
// ============================================================================
module drain_bench
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg  = SauClusterCfg,
  parameter string    Name = "cluster"
) (
  input  logic clk_i,
  output int   passed_o,
  output int   failed_o,
  output logic done_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int NumReq = Cfg.num_req;
  localparam int NumBanks = Cfg.num_lock_banks;
  localparam int Depth = Cfg.release_queue_depth;
  localparam int Quiet = Cfg.drain_quiet_cycles;
  localparam int AgeMax = (1 << Cfg.age_bits) - 1;
  localparam int MaxShown = 20;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                                     rst_n;
  logic          [  NumReq-1:0]             rel_accept;
  sau_rel_push_t [NumBanks-1:0]             rel_push;
  logic          [  NumReq-1:0]             rel_room;
  sau_rel_cand_t [NumBanks-1:0][NumReq-1:0] rel_cand;
  logic          [NumBanks-1:0][NumReq-1:0] rel_pop;
  sau_rel_push_t [NumBanks-1:0]             rel_drop;
  logic          [  NumReq-1:0]             drain_req;
  logic          [  NumReq-1:0]             drain_ack;

  sau_drain #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .rel_accept_i(rel_accept),
    .rel_push_i  (rel_push),
    .rel_room_o  (rel_room),
    .rel_cand_o  (rel_cand),
    .rel_pop_i   (rel_pop),
    .rel_drop_i  (rel_drop),
    .drain_req_o (drain_req),
    .drain_ack_i (drain_ack)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Entries sit in any free position. The oldest completion is the one with
  // the earliest timestamp, then the lowest insertion number, so the model
  // shares no slot choice or order matrix with the design.
  typedef struct {
    bit          valid;
    bit          covered;
    bit          done;
    int unsigned seq;
    int unsigned lock;
    int unsigned ticket;
    longint      offered_from;
  } ref_entry_t;

  ref_entry_t  model_q       [NumReq] [Depth];
  bit          model_drain   [NumReq];
  bit          model_accepted[NumReq];
  // A bank that took a completion of a requester, or dropped its releases,
  // sees no offer of that requester in the next cycle, in which the lock
  // bank is busy.
  bit          model_hidden  [NumReq] [NumBanks];
  int unsigned next_seq;
  longint      cycle;
  longint      first_cycle;

  function automatic void model_reset();
    for (int r = 0; r < NumReq; r++) begin
      for (int i = 0; i < Depth; i++) begin
        model_q[r][i] = '{default: 0};
      end
      model_drain[r]    = 1'b0;
      model_accepted[r] = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        model_hidden[r][b] = 1'b0;
      end
    end
    first_cycle = cycle + 1;
  endfunction

  function automatic int model_count(int r);
    int count = 0;
    for (int i = 0; i < Depth; i++) begin
      count += int'(model_q[r][i].valid);
    end
    return count;
  endfunction

  function automatic bit model_room(int r);
    return (model_count(r) + int'(model_accepted[r])) < Depth;
  endfunction

  // Position of the oldest completion of requester r on bank b, or -1
  function automatic int model_oldest(int r, int b);
    int pick = -1;
    for (int i = 0; i < Depth; i++) begin
      if (model_q[r][i].valid && model_q[r][i].done && (model_q[r][i].lock % NumBanks == b)) begin
        if (pick < 0
            || model_q[r][i].offered_from < model_q[r][pick].offered_from
            || (model_q[r][i].offered_from == model_q[r][pick].offered_from
                && model_q[r][i].seq < model_q[r][pick].seq)) begin
          pick = i;
        end
      end
    end
    return pick;
  endfunction

  // ==========================================================================
  // Stimulus state
  // ==========================================================================
  typedef struct {
    bit          valid;
    int unsigned req;
    int unsigned lock;
    int unsigned ticket;
  } pending_push_t;

  pending_push_t pending           [NumBanks];
  int            ack_timer         [  NumReq];
  int            late_ack          [  NumReq];
  int            reset_left;

  // Phase settings, in percent
  int            accept_rate;
  int            pop_rate;
  int            refuse_rate;
  int            ack_delay_max;
  int            stray_rate;
  int            reset_rate;
  int            drop_rate;
  bit            directed;

  int            phase_errors;
  int            shown;
  bit            running;

  // Activity seen in the current phase
  int            seen_pushes;
  int            seen_pops;
  int            seen_acks;
  int            seen_ignored_acks;
  int            seen_quick_rises;
  int            seen_full;
  int            seen_resets;
  int            seen_saturated;
  int            seen_drops;
  int            seen_drops_uncovered;
  int            seen_drops_covered;
  int            seen_drops_done;
  int            seen_drops_at_ack;
  int            seen_empty_acks;
  int            seen_withheld;
  longint        last_ack_cycle    [  NumReq];

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void report(string what);
    phase_errors++;
    if (shown < MaxShown) begin
      $display("%s cycle %0d: %s", Name, cycle, what);
      shown++;
    end
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================
  task automatic check_outputs();
    for (int r = 0; r < NumReq; r++) begin
      if (drain_req[r] !== model_drain[r]) begin
        report($sformatf(
               "requester %0d drain request %b, expected %b", r, drain_req[r], model_drain[r]));
      end
      if (rel_room[r] !== model_room(r)) begin
        report($sformatf("requester %0d room %b, expected %b", r, rel_room[r], model_room(r)));
      end
      for (int b = 0; b < NumBanks; b++) begin
        int     pick;
        longint age;
        pick = model_oldest(r, b);
        if (model_hidden[r][b]) begin
          if (pick >= 0) seen_withheld++;
          pick = -1;
        end
        if (rel_cand[b][r].valid !== (pick >= 0)) begin
          report(
              $sformatf(
              "requester %0d bank %0d offer %b, expected %b", r, b, rel_cand[b][r].valid, pick >= 0
              ));
        end else if (pick >= 0) begin
          age = cycle - model_q[r][pick].offered_from;
          if (age >= AgeMax) begin
            age = AgeMax;
            seen_saturated++;
          end
          if (rel_cand[b][r].lock !== LockIdW'(model_q[r][pick].lock)
              || rel_cand[b][r].ticket !== TicketW'(model_q[r][pick].ticket)
              || rel_cand[b][r].age !== AgeW'(age)) begin
            report($sformatf(
                   "requester %0d bank %0d offers lock %0d ticket %0d age %0d, expected %0d %0d %0d",
                   r,
                   b,
                   rel_cand[b][r].lock,
                   rel_cand[b][r].ticket,
                   rel_cand[b][r].age,
                   model_q[r][pick].lock,
                   model_q[r][pick].ticket,
                   age
                   ));
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Stimulus for one cycle
  // ==========================================================================
  task automatic drive_inputs();
    bit taken_req[NumReq];

    rel_accept = '0;
    rel_push   = '0;
    rel_pop    = '0;
    rel_drop   = '0;
    drain_ack  = '0;

    // Directed cases drive the inputs themselves
    if (directed) return;

    // Block reset
    if (reset_left > 0) begin
      reset_left--;
      rst_n = (reset_left == 0);
    end else if (reset_rate > 0 && (|drain_req) && ($urandom % 1000) < reset_rate) begin
      rst_n      = 1'b0;
      reset_left = 1 + $urandom % 3;
      // Late acknowledgments of the drains cut off by the reset land inside
      // the quiet period.
      for (int r = 0; r < NumReq; r++) begin
        late_ack[r]  = (drain_req[r] && chance(60)) ? reset_left + $urandom % Quiet : -1;
        ack_timer[r] = -1;
      end
    end

    if (!rst_n) begin
      for (int b = 0; b < NumBanks; b++) pending[b].valid = 1'b0;
    end

    // Acknowledgments
    for (int r = 0; r < NumReq; r++) begin
      if (late_ack[r] >= 0) begin
        if (late_ack[r] == 0) drain_ack[r] = 1'b1;
        late_ack[r]--;
      end
      if (rst_n && drain_req[r]) begin
        if (ack_timer[r] < 0)
          ack_timer[r] = (ack_delay_max > 0) ? $urandom % (ack_delay_max + 1) : 0;
        if (ack_timer[r] == 0) drain_ack[r] = 1'b1;
        ack_timer[r]--;
      end else if (chance(stray_rate)) begin
        drain_ack[r] = 1'b1;
      end
    end

    if (!rst_n || cycle == first_cycle) return;

    // Pushes of the releases accepted in the previous cycle
    for (int b = 0; b < NumBanks; b++) begin
      if (pending[b].valid) begin
        rel_push[b].valid  = 1'b1;
        rel_push[b].req_id = ReqIdW'(pending[b].req);
        rel_push[b].lock   = LockIdW'(pending[b].lock);
        rel_push[b].ticket = TicketW'(pending[b].ticket);
      end
      pending[b].valid = 1'b0;
    end

    // One event per bank: a completion or a release
    for (int r = 0; r < NumReq; r++) taken_req[r] = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      int offers[$];
      int start;
      for (int r = 0; r < NumReq; r++) begin
        if (rel_cand[b][r].valid && model_oldest(r, b) >= 0) offers.push_back(r);
      end
      if (offers.size() > 0 && chance(pop_rate)) begin
        int r;
        r             = offers[$urandom%offers.size()];
        rel_pop[b][r] = 1'b1;
      end else if (chance(accept_rate)) begin
        start = $urandom % NumReq;
        for (int k = 0; k < NumReq; k++) begin
          int r;
          r = (start + k) % NumReq;
          if (!taken_req[r] && model_room(r) && rel_room[r]) begin
            taken_req[r]      = 1'b1;
            rel_accept[r]     = 1'b1;
            pending[b].valid  = !chance(refuse_rate);
            pending[b].req    = r;
            pending[b].lock   = ($urandom % (Cfg.num_locks / NumBanks)) * NumBanks + b;
            pending[b].ticket = $urandom % (1 << Cfg.ticket_bits);
            break;
          end
        end
      end
    end

    // Force-advance of a releasing lock on a bank that takes no other event.
    // Half of the drops go to a requester acknowledged in this cycle, where
    // they meet the completion of the same entries.
    if (chance(drop_rate)) begin
      int b;
      int r;
      int locks[$];
      int acked[$];
      b = $urandom % NumBanks;
      r = $urandom % NumReq;
      for (int k = 0; k < NumReq; k++) begin
        if (drain_ack[k] && drain_req[k]) acked.push_back(k);
      end
      if (acked.size() > 0 && chance(50)) r = acked[$urandom%acked.size()];
      if (rel_pop[b] == '0 && !rel_push[b].valid) begin
        for (int i = 0; i < Depth; i++) begin
          if (model_q[r][i].valid && (model_q[r][i].lock % NumBanks == b)) begin
            locks.push_back(model_q[r][i].lock);
          end
        end
        rel_drop[b].valid  = 1'b1;
        rel_drop[b].req_id = ReqIdW'(r);
        rel_drop[b].ticket = TicketW'($urandom % (1 << Cfg.ticket_bits));
        if (locks.size() > 0 && chance(85)) begin
          rel_drop[b].lock = LockIdW'(locks[$urandom%locks.size()]);
        end else begin
          rel_drop[b].lock = LockIdW'(($urandom % (Cfg.num_locks / NumBanks)) * NumBanks + b);
        end
      end
    end
  endtask

  // ==========================================================================
  // Reference step at the end of a cycle
  // ==========================================================================
  function automatic void model_step();
    bit ack_taken[NumReq];
    bit rise     [NumReq];

    if (!rst_n) begin
      model_reset();
      seen_resets++;
      return;
    end

    // Pops use the state at the start of the cycle
    for (int b = 0; b < NumBanks; b++) begin
      for (int r = 0; r < NumReq; r++) begin
        model_hidden[r][b] = rel_pop[b][r];
        if (rel_pop[b][r]) begin
          int pick;
          pick = model_oldest(r, b);
          if (pick < 0) report($sformatf("bank %0d popped requester %0d with no completion", b, r));
          else model_q[r][pick].valid = 1'b0;
          seen_pops++;
        end
      end
    end

    for (int r = 0; r < NumReq; r++) begin
      bit uncovered;
      bit pending_cover;
      ack_taken[r]  = model_drain[r] && drain_ack[r];
      uncovered     = 1'b0;
      pending_cover = 1'b0;
      for (int i = 0; i < Depth; i++) begin
        if (model_q[r][i].valid && !model_q[r][i].covered) uncovered = 1'b1;
        if (model_q[r][i].valid && model_q[r][i].covered && !model_q[r][i].done) begin
          pending_cover = 1'b1;
        end
      end
      rise[r] = !model_drain[r] && !drain_ack[r] && uncovered && (cycle + 1 >= first_cycle + Quiet);
      if (ack_taken[r] && !pending_cover) seen_empty_acks++;
    end

    // A force-advance removes every entry of the old holder for the lock,
    // whatever its state, at the end of the cycle.
    for (int b = 0; b < NumBanks; b++) begin
      if (rel_drop[b].valid) begin
        int r;
        r = int'(rel_drop[b].req_id);
        model_hidden[r][b] = 1'b1;
        seen_drops++;
        for (int i = 0; i < Depth; i++) begin
          if (model_q[r][i].valid && model_q[r][i].lock == int'(rel_drop[b].lock)) begin
            if (!model_q[r][i].covered) seen_drops_uncovered++;
            else if (!model_q[r][i].done) seen_drops_covered++;
            else seen_drops_done++;
            if (ack_taken[r] && model_q[r][i].covered && !model_q[r][i].done) seen_drops_at_ack++;
            model_q[r][i].valid = 1'b0;
          end
        end
      end
    end

    for (int r = 0; r < NumReq; r++) begin
      for (int i = 0; i < Depth; i++) begin
        if (rise[r] && model_q[r][i].valid) model_q[r][i].covered = 1'b1;
        if (ack_taken[r] && model_q[r][i].valid && model_q[r][i].covered
            && !model_q[r][i].done) begin
          model_q[r][i].done         = 1'b1;
          model_q[r][i].offered_from = cycle + 1;
        end
      end
      if (ack_taken[r]) begin
        seen_acks++;
        last_ack_cycle[r] = cycle;
      end
      if (drain_ack[r] && !model_drain[r]) seen_ignored_acks++;
      if (rise[r] && cycle == last_ack_cycle[r] + 1) seen_quick_rises++;
      if (model_count(r) == Depth) seen_full++;
      model_drain[r]    = rise[r] || (model_drain[r] && !ack_taken[r]);
      model_accepted[r] = rel_accept[r];
    end

    // Pushes take any free position, which the room rule guarantees
    for (int b = 0; b < NumBanks; b++) begin
      if (rel_push[b].valid) begin
        int r;
        int slot;
        r    = int'(rel_push[b].req_id);
        slot = -1;
        for (int i = 0; i < Depth; i++) begin
          if (!model_q[r][i].valid && slot < 0) slot = i;
        end
        if (slot < 0) begin
          report($sformatf("requester %0d release queue overflow", r));
        end else begin
          model_q[r][slot] = '{
              valid: 1'b1,
              covered: 1'b0,
              done: 1'b0,
              seq: next_seq,
              lock: rel_push[b].lock,
              ticket: rel_push[b].ticket,
              offered_from: 0
          };
          next_seq++;
          seen_pushes++;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Directed force-advance cases
  // ==========================================================================
  // Requester 3 releases lock 5, and a second lock of the same bank serves
  // where a case needs two entries.
  localparam int DirReq = 3;
  localparam int DirLock = 5;
  localparam int DirOther = DirLock + NumBanks;
  localparam int DirBank = DirLock % NumBanks;

  function automatic void expect_that(bit ok, string what);
    if (!ok) report(what);
  endfunction

  // Returns in the next cycle with its inputs cleared, after the outputs
  // have been checked against the reference.
  task automatic next_cycle();
    @(negedge clk_i);
    #1;
  endtask

  task automatic expect_offer(bit valid, int lock = 0, int ticket = 0, int age = 0);
    sau_rel_cand_t cand;
    cand = rel_cand[DirBank][DirReq];
    if (!valid) begin
      expect_that(!cand.valid, $sformatf("offer of lock %0d ticket %0d, expected none", cand.lock,
                                         cand.ticket));
    end else begin
      expect_that(cand.valid && cand.lock == LockIdW'(lock) && cand.ticket == TicketW'(ticket)
                  && cand.age == AgeW'(age), $sformatf(
                  "offer valid %b lock %0d ticket %0d age %0d, expected lock %0d ticket %0d age %0d",
                  cand.valid,
                  cand.lock,
                  cand.ticket,
                  cand.age,
                  lock,
                  ticket,
                  age
                  ));
    end
  endtask

  task automatic expect_drain(bit high);
    expect_that(drain_req[DirReq] === high, $sformatf("drain request %b, expected %b",
                                                      drain_req[DirReq], high));
  endtask

  // Release accepted in this cycle, pushed in the next; returns in the
  // cycle after the push.
  task automatic release_lock(int lock, int ticket);
    rel_accept[DirReq] = 1'b1;
    next_cycle();
    rel_push[DirBank].valid  = 1'b1;
    rel_push[DirBank].req_id = ReqIdW'(DirReq);
    rel_push[DirBank].lock   = LockIdW'(lock);
    rel_push[DirBank].ticket = TicketW'(ticket);
    next_cycle();
  endtask

  task automatic drop_lock(int lock);
    rel_drop[DirBank].valid  = 1'b1;
    rel_drop[DirBank].req_id = ReqIdW'(DirReq);
    rel_drop[DirBank].lock   = LockIdW'(lock);
  endtask

  task automatic acknowledge();
    drain_ack[DirReq] = 1'b1;
  endtask

  task automatic pop_offer();
    rel_pop[DirBank][DirReq] = 1'b1;
  endtask

  task automatic expect_empty();
    expect_drain(1'b0);
    expect_offer(1'b0);
    expect_that(model_count(DirReq) == 0 && rel_room[DirReq], "release queue not empty");
  endtask

  task automatic run_directed();
    directed = 1'b1;
    next_cycle();
    expect_empty();

    // Drop before the request rises: the entry was in the queue, so the
    // request still rises and takes an acknowledgment with nothing covered.
    release_lock(DirLock, 11);
    expect_drain(1'b0);
    drop_lock(DirLock);
    next_cycle();
    expect_drain(1'b1);
    expect_offer(1'b0);
    acknowledge();
    next_cycle();
    repeat (3) begin
      expect_empty();
      next_cycle();
    end

    // Same, with an ignored acknowledgment that holds the request low
    release_lock(DirLock, 12);
    drop_lock(DirLock);
    acknowledge();
    next_cycle();
    repeat (3) begin
      expect_empty();
      next_cycle();
    end

    // Drop while the request covers the entry
    release_lock(DirLock, 13);
    next_cycle();
    expect_drain(1'b1);
    drop_lock(DirLock);
    next_cycle();
    expect_drain(1'b1);
    expect_offer(1'b0);
    next_cycle();
    acknowledge();
    next_cycle();
    repeat (3) begin
      expect_empty();
      next_cycle();
    end

    // Drop in the cycle of the acknowledgment
    release_lock(DirLock, 14);
    next_cycle();
    expect_drain(1'b1);
    acknowledge();
    drop_lock(DirLock);
    next_cycle();
    repeat (3) begin
      expect_empty();
      next_cycle();
    end

    // Drop of an offered completion: the younger one of the bank moves up
    release_lock(DirLock, 15);
    next_cycle();
    acknowledge();
    next_cycle();
    expect_offer(1'b1, DirLock, 15, 0);
    release_lock(DirOther, 16);
    next_cycle();
    expect_drain(1'b1);
    acknowledge();
    next_cycle();
    expect_offer(1'b1, DirLock, 15, 4);
    drop_lock(DirLock);
    next_cycle();
    expect_offer(1'b0);
    next_cycle();
    expect_offer(1'b1, DirOther, 16, 2);
    pop_offer();
    next_cycle();
    repeat (3) begin
      expect_empty();
      next_cycle();
    end

    // Stale release after a force-advance and a retake: the acknowledgment
    // of the first drain must not complete the second release.
    release_lock(DirLock, 20);
    next_cycle();
    expect_drain(1'b1);
    drop_lock(DirLock);
    next_cycle();
    release_lock(DirLock, 21);
    expect_drain(1'b1);
    acknowledge();
    next_cycle();
    expect_drain(1'b0);
    expect_offer(1'b0);
    next_cycle();
    expect_drain(1'b1);
    expect_offer(1'b0);
    acknowledge();
    next_cycle();
    expect_offer(1'b1, DirLock, 21, 0);
    pop_offer();
    next_cycle();
    repeat (3) begin
      expect_empty();
      next_cycle();
    end

    directed = 1'b0;
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  // Checks and stimulus at the falling edge, the reference at the rising
  // edge. Each runs in one process only, so the phases below just wait.
  always @(negedge clk_i) begin
    if (running) begin
      check_outputs();
      drive_inputs();
    end
  end

  always @(posedge clk_i) begin
    if (running) begin
      model_step();
      cycle++;
    end
  end

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk_i);
    #1;
  endtask

  task automatic settle();
    // Let every queue empty with quick acknowledgments and pops
    accept_rate   = 0;
    pop_rate      = 100;
    ack_delay_max = 2;
    stray_rate    = 0;
    reset_rate    = 0;
    drop_rate     = 0;
    run_cycles(4 * Depth + Quiet + 20);
  endtask

  function automatic void clear_activity();
    seen_pushes       = 0;
    seen_pops         = 0;
    seen_acks         = 0;
    seen_ignored_acks = 0;
    seen_quick_rises  = 0;
    seen_full         = 0;
    seen_resets       = 0;
    seen_saturated    = 0;
    seen_drops           = 0;
    seen_drops_uncovered = 0;
    seen_drops_covered   = 0;
    seen_drops_done      = 0;
    seen_drops_at_ack    = 0;
    seen_empty_acks      = 0;
    seen_withheld        = 0;
  endfunction

  // A phase that never reached the case it is meant for fails.
  function automatic void require(string what, int count);
    if (count == 0) report($sformatf("no %s in this phase", what));
  endfunction

  task automatic finish_phase(string phase);
    require("push", seen_pushes);
    require("pop", seen_pops);
    require("acknowledgment", seen_acks);
    $display(
        "%s %s: %0d pushes, %0d pops, %0d acks, %0d ignored acks, %0d quick rises, %0d full, %0d reset cycles, %0d saturated offers, %0d held back",
        Name, phase, seen_pushes, seen_pops, seen_acks, seen_ignored_acks, seen_quick_rises,
        seen_full, seen_resets, seen_saturated, seen_withheld);
    if (seen_drops > 0) begin
      $display(
          "%s %s: %0d drops, removing %0d uncovered, %0d covered and %0d done entries, %0d at an acknowledgment, %0d empty acks",
          Name, phase, seen_drops, seen_drops_uncovered, seen_drops_covered, seen_drops_done,
          seen_drops_at_ack, seen_empty_acks);
    end
    if (phase_errors == 0) begin
      passed_o++;
      $display("%s %s: pass", Name, phase);
    end else begin
      failed_o++;
      $display("%s %s: FAIL, %0d mismatches", Name, phase, phase_errors);
    end
    phase_errors = 0;
    clear_activity();
  endtask

  initial begin
    passed_o     = 0;
    failed_o     = 0;
    done_o       = 1'b0;
    phase_errors = 0;
    shown        = 0;
    next_seq     = 0;
    cycle        = 0;
    reset_left   = 0;
    rst_n        = 1'b1;
    rel_accept   = '0;
    rel_push     = '0;
    rel_pop      = '0;
    rel_drop     = '0;
    drain_ack    = '0;
    refuse_rate  = 10;
    drop_rate    = 0;
    directed     = 1'b0;
    for (int r = 0; r < NumReq; r++) begin
      ack_timer[r]      = -1;
      late_ack[r]       = -1;
      last_ack_cycle[r] = -2;
    end
    clear_activity();
    for (int b = 0; b < NumBanks; b++) pending[b].valid = 1'b0;
    model_reset();

    // Block reset at start, asserted apart from any clock edge
    #1;
    rst_n      = 1'b0;
    reset_left = 3;
    running    = 1'b1;
    run_cycles(3);

    // Random traffic
    accept_rate   = 40;
    pop_rate      = 50;
    ack_delay_max = 8;
    stray_rate    = 5;
    drop_rate     = 2;
    run_cycles(4000);
    settle();
    require("completion held back in the cycle after a pop or drop", seen_withheld);
    finish_phase("random traffic");

    // Acknowledgments while the request is low
    accept_rate   = 20;
    pop_rate      = 60;
    ack_delay_max = 4;
    stray_rate    = 50;
    run_cycles(2000);
    settle();
    require("ignored acknowledgment", seen_ignored_acks);
    finish_phase("ack while low");

    // Back-to-back drains: immediate acknowledgments and pops
    accept_rate   = 70;
    pop_rate      = 100;
    ack_delay_max = 0;
    stray_rate    = 0;
    run_cycles(2000);
    settle();
    require("rise right after an acknowledgment", seen_quick_rises);
    finish_phase("back-to-back drains");

    // Full queues: fast releases, slow drains, rare pops
    accept_rate   = 90;
    pop_rate      = 15;
    ack_delay_max = 30;
    stray_rate    = 2;
    drop_rate     = 2;
    run_cycles(3000);
    settle();
    require("full queue", seen_full);
    finish_phase("full queues");

    // Block reset while drains are outstanding
    accept_rate   = 50;
    pop_rate      = 40;
    ack_delay_max = 12;
    stray_rate    = 5;
    reset_rate    = 15;
    drop_rate     = 3;
    run_cycles(5000);
    settle();
    require("reset cycle", seen_resets);
    require("ignored acknowledgment", seen_ignored_acks);
    finish_phase("reset mid-drain");

    // Completions left unpopped until their age saturates
    accept_rate   = 60;
    pop_rate      = 0;
    ack_delay_max = 3;
    stray_rate    = 0;
    run_cycles(100);
    accept_rate = 0;
    run_cycles(AgeMax + 50);
    pop_rate = 30;
    run_cycles(200);
    settle();
    require("saturated age", seen_saturated);
    finish_phase("age saturation");

    // Force-advances of releasing locks
    accept_rate   = 60;
    pop_rate      = 40;
    ack_delay_max = 6;
    stray_rate    = 5;
    drop_rate     = 25;
    run_cycles(4000);
    settle();
    require("drop of an uncovered entry", seen_drops_uncovered);
    require("drop of a covered entry", seen_drops_covered);
    require("drop of a completed entry", seen_drops_done);
    require("drop at an acknowledgment", seen_drops_at_ack);
    require("acknowledgment with nothing covered", seen_empty_acks);
    finish_phase("force-advance drops");

    // Directed force-advance cases
    run_directed();
    settle();
    finish_phase("force-advance directed");

    running = 1'b0;
    done_o  = 1'b1;
  end

endmodule
