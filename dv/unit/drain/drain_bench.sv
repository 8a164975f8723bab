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
  sau_rel_pop_t  [NumBanks-1:0]             rel_pop;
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
    drain_ack  = '0;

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
        r                 = offers[$urandom%offers.size()];
        rel_pop[b].valid  = 1'b1;
        rel_pop[b].req_id = ReqIdW'(r);
        rel_pop[b].slot   = rel_cand[b][r].slot;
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
  endtask

  // ==========================================================================
  // Reference step at the end of a cycle
  // ==========================================================================
  function automatic void model_step();
    if (!rst_n) begin
      model_reset();
      seen_resets++;
      return;
    end

    // Pops use the state at the start of the cycle
    for (int b = 0; b < NumBanks; b++) begin
      if (rel_pop[b].valid) begin
        int r;
        int pick;
        r    = int'(rel_pop[b].req_id);
        pick = model_oldest(r, b);
        if (pick < 0) report($sformatf("bank %0d popped requester %0d with no completion", b, r));
        else model_q[r][pick].valid = 1'b0;
        seen_pops++;
      end
    end

    for (int r = 0; r < NumReq; r++) begin
      bit ack_taken;
      bit uncovered;
      bit rise;
      ack_taken = model_drain[r] && drain_ack[r];
      uncovered = 1'b0;
      for (int i = 0; i < Depth; i++) begin
        if (model_q[r][i].valid && !model_q[r][i].covered) uncovered = 1'b1;
      end
      rise = !model_drain[r] && !drain_ack[r] && uncovered && (cycle + 1 >= first_cycle + Quiet);
      for (int i = 0; i < Depth; i++) begin
        if (rise && model_q[r][i].valid) model_q[r][i].covered = 1'b1;
        if (ack_taken && model_q[r][i].valid && model_q[r][i].covered && !model_q[r][i].done) begin
          model_q[r][i].done         = 1'b1;
          model_q[r][i].offered_from = cycle + 1;
        end
      end
      if (ack_taken) begin
        seen_acks++;
        last_ack_cycle[r] = cycle;
      end
      if (drain_ack[r] && !model_drain[r]) seen_ignored_acks++;
      if (rise && cycle == last_ack_cycle[r] + 1) seen_quick_rises++;
      if (model_count(r) == Depth) seen_full++;
      model_drain[r]    = rise || (model_drain[r] && !ack_taken);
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
        "%s %s: %0d pushes, %0d pops, %0d acks, %0d ignored acks, %0d quick rises, %0d full, %0d reset cycles, %0d saturated offers",
        Name, phase, seen_pushes, seen_pops, seen_acks, seen_ignored_acks, seen_quick_rises,
        seen_full, seen_resets, seen_saturated);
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
    drain_ack    = '0;
    refuse_rate  = 10;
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
    run_cycles(4000);
    settle();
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

    running = 1'b0;
    done_o  = 1'b1;
  end

endmodule
