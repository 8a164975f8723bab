// ============================================================================
// ingress_bench.sv
// Ingress stimulus, reference model and checks
// ============================================================================
module ingress_bench
  import sau_pkg::*;
#(
  parameter sau_cfg_t    Cfg       = SauClusterCfg,
  parameter string       Name      = "cluster",
  parameter int unsigned NumCycles = 20000
) (
  input  logic clk_i,
  output int   passed_o,
  output int   failed_o,
  output logic done_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int NumReq = Cfg.num_req;
  localparam int NumBanks = Cfg.num_lock_banks;
  localparam int NumLanes = Cfg.num_mem_banks * Cfg.lanes_per_bank;
  localparam int Depth = Cfg.port_queue_depth;
  localparam int AgeMax = (1 << Cfg.age_bits) - 1;
  localparam int InputAgeMax = (1 << AgeW) - 1;
  localparam int MemBytes = Cfg.num_mem_banks * Cfg.words_per_bank * 8;
  localparam int TotalWords = MemBytes / 8;
  localparam int Supervisor = NumReq;
  localparam int MaxReports = 20;
  localparam int ResetInterval = 4000;

  typedef enum int {
    KIND_MEM,
    KIND_LOCK,
    KIND_DB,
    KIND_NONE
  } kind_e;

  typedef struct {
    bit         valid;
    int         stamp;
    logic [1:0] slot;
    logic [7:0] lock;
    logic [7:0] ticket;
  } compl_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                                     rst_n;
  logic          [  NumReq-1:0]             req_valid;
  logic          [  NumReq-1:0]             req_ready;
  sau_req_t      [  NumReq-1:0]             req;
  logic          [  NumReq-1:0]             in_reset;
  sau_lane_op_t  [NumLanes-1:0]             lane_op;
  sau_db_op_t                               db_op;
  sau_lock_evt_t [NumBanks-1:0]             lock_evt;
  logic          [NumBanks-1:0]             lock_busy;
  sau_result_t   [  NumReq-1:0]             err;
  logic          [  NumReq-1:0]             rel_room;
  logic          [  NumReq-1:0]             rel_accept;
  sau_rel_cand_t [NumBanks-1:0][NumReq-1:0] rel_cand;
  logic          [NumBanks-1:0][NumReq-1:0] rel_pop;
  sau_cmd_t                                 cmd;
  logic          [    AgeW-1:0]             cmd_age;
  logic                                     cmd_accept;

  sau_ingress #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .req_valid_i   (req_valid),
    .req_ready_o   (req_ready),
    .req_i         (req),
    .in_reset_i    (in_reset),
    .lane_op_o     (lane_op),
    .db_op_o       (db_op),
    .lock_evt_o    (lock_evt),
    .lock_busy_i   (lock_busy),
    .advance_hold_i('0),
    .err_o         (err),
    .rel_room_i    (rel_room),
    .rel_accept_o  (rel_accept),
    .rel_cand_i    (rel_cand),
    .rel_pop_o     (rel_pop),
    .cmd_i         (cmd),
    .cmd_age_i     (cmd_age),
    .cmd_accept_o  (cmd_accept)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================
  sau_req_t port_q    [  NumReq] [     $];
  int       head_stamp[  NumReq];
  int       lane_last [NumLanes];
  int       db_last;
  compl_t   compl     [NumBanks] [NumReq];
  bit       cmd_valid;
  int       cmd_stamp;
  int       now;

  // Per-cycle stimulus state
  int load      [  NumReq];
  int reset_left[  NumReq];
  int busy_left [NumBanks];
  bit taken     [  NumReq];

  // Per-cycle expectations
  bit          exp_ready      [  NumReq];
  bit          accepted       [  NumReq];
  int          lane_win       [NumLanes];
  int          db_win;
  int          bank_win       [NumBanks];
  bit          bank_win_compl [NumBanks];
  bit          err_now        [  NumReq];
  bit          err_prev       [  NumReq];
  sau_status_e err_status_now [  NumReq];
  sau_status_e err_status_prev[  NumReq];

  // Coverage of the arbitration cases
  int seen_lane_contention;
  int seen_bank_contention;
  int seen_age_tie;
  int seen_compl_over_head;
  int seen_cmd_accept;
  int seen_saturated_tie;
  int seen_release_blocked;
  int seen_busy_waiting;
  int seen_error;
  int seen_reset_flush;

  // ==========================================================================
  // Checks
  // ==========================================================================
  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReports) begin
        $display("[%s] cycle %0d: %s", Name, now, what);
      end
    end
  endfunction

  // ==========================================================================
  // Reference decode
  // ==========================================================================
  function automatic void decode(input sau_op_e opcode, input logic size64,
                                 input logic [15:0] address, output sau_status_e status,
                                 output kind_e kind);
    int op;
    int addr;
    int core;
    int doorbell;

    op     = int'(opcode);
    addr   = int'(address);
    status = ST_OK;

    if (op <= 'h09) begin
      kind = KIND_MEM;
    end else if (op >= 'h10 && op <= 'h12) begin
      kind = KIND_LOCK;
    end else if (op >= 'h18 && op <= 'h1d) begin
      kind = KIND_DB;
    end else begin
      kind = KIND_NONE;
    end

    core     = (addr / 32) % 16;
    doorbell = addr % 32;
    case (kind)
      KIND_NONE: status = ST_BAD_OP;
      KIND_MEM: begin
        if (addr >= MemBytes) begin
          status = ST_RANGE;
        end else if (addr % (size64 ? 8 : 4) != 0) begin
          status = ST_MISALIGNED;
        end
      end
      KIND_LOCK: begin
        if (addr >= 256 || addr >= int'(Cfg.num_locks)) begin
          status = ST_RANGE;
        end
      end
      default: begin
        if (opcode != OP_TIME_READ) begin
          if (addr >= 512 || core >= int'(Cfg.num_cores)) begin
            status = ST_RANGE;
          end else if (doorbell >= int'(Cfg.doorbells_per_core)
                       && opcode != OP_DB_CLAIM && opcode != OP_DB_ENABLE) begin
            status = ST_RANGE;
          end
        end
      end
    endcase
  endfunction

  function automatic int lane_of(logic [15:0] address);
    return (int'(address) / 8) % NumLanes;
  endfunction

  function automatic int bank_of(int lock);
    return lock % NumBanks;
  endfunction

  function automatic int saturate(int age);
    return (age > AgeMax) ? AgeMax : age;
  endfunction

  function automatic int input_age(int age);
    return (age > InputAgeMax) ? InputAgeMax : age;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic sau_req_t make_request();
    sau_req_t q;
    int       pick;
    int       word;
    int       lock;

    q.data   = random64();
    q.cmp    = random64();
    q.size64 = 1'($urandom_range(0, 1));
    pick     = $urandom_range(0, 99);

    if (pick < 40) begin
      // Crowd half of the traffic into two lanes
      q.op = sau_op_e'($urandom_range(0, 9));
      word = $urandom_range(0, TotalWords - 1);
      if ($urandom_range(0, 1) == 1) begin
        word = word - (word % NumLanes) + $urandom_range(0, 1);
      end
      q.addr = 16'(word * 8 + (q.size64 ? 0 : 4 * $urandom_range(0, 1)));
    end else if (pick < 65) begin
      case ($urandom_range(
          0, 4
      ))
        0, 1:    q.op = OP_RELEASE;
        2:       q.op = OP_CANCEL;
        default: q.op = OP_TAKE;
      endcase
      lock = $urandom_range(0, int'(Cfg.num_locks) - 1);
      if ($urandom_range(0, 1) == 1) begin
        lock = lock - bank_of(lock);
      end
      q.addr = 16'(lock);
    end else if (pick < 82) begin
      q.op = sau_op_e'($urandom_range('h18, 'h1d));
      q.addr = 16'($urandom_range(0, int'(Cfg.num_cores) - 1) * 32 +
                   $urandom_range(0, int'(Cfg.doorbells_per_core) - 1));
    end else if (pick < 88) begin
      // Misaligned memory operation in range
      q.op     = sau_op_e'($urandom_range(0, 9));
      q.size64 = 1'b1;
      q.addr   = 16'($urandom_range(0, MemBytes - 1) | (1 + $urandom_range(0, 1)));
    end else begin
      q.op   = sau_op_e'($urandom_range(0, 31));
      q.addr = 16'($urandom_range(0, 'hffff));
      if ($urandom_range(0, 1) == 1) begin
        q.addr = q.addr & 16'h03ff;
      end
    end
    return q;
  endfunction

  task automatic drive_inputs(bit first_cycle);
    for (int r = 0; r < NumReq; r++) begin
      if (first_cycle) begin
        in_reset[r] = 1'b1;
      end else if (reset_left[r] > 0) begin
        in_reset[r] = 1'b1;
        reset_left[r]--;
      end else if ($urandom_range(0, 599) == 0) begin
        in_reset[r]   = 1'b1;
        reset_left[r] = $urandom_range(0, 3);
      end else begin
        in_reset[r] = 1'b0;
      end

      // The requester holds its request until it is taken. In the first
      // cycle after a block reset every port offers an operation on lane 0,
      // which checks the round-robin start.
      if (first_cycle) begin
        req_valid[r] = 1'b1;
        req[r]       = make_request();
        req[r].op    = OP_FETCH_ADD;
        req[r].addr  = 16'($urandom_range(0, TotalWords / NumLanes - 1) * NumLanes * 8);
      end else if (in_reset[r] && $urandom_range(0, 1) == 0) begin
        req_valid[r] = 1'b0;
      end else if (!req_valid[r] || taken[r]) begin
        req_valid[r] = $urandom_range(1, 100) <= load[r];
        req[r]       = make_request();
      end

      rel_room[r] = $urandom_range(0, 3) != 0;
    end

    for (int b = 0; b < NumBanks; b++) begin
      if (busy_left[b] > 0) begin
        lock_busy[b] = 1'b1;
        busy_left[b]--;
      end else if ($urandom_range(0, 4) == 0) begin
        lock_busy[b] = 1'b1;
        busy_left[b] = $urandom_range(0, 3);
      end else begin
        lock_busy[b] = 1'b0;
      end

      for (int r = 0; r < NumReq; r++) begin
        if (!compl[b][r].valid && $urandom_range(0, 29) == 0) begin
          compl[b][r].valid = 1'b1;
          compl[b][r].stamp = now - $urandom_range(0, 3);
          compl[b][r].slot = 2'($urandom_range(0, 3));
          compl[b][r].ticket = 8'($urandom_range(0, 255));
          compl[b][r].lock =
              8'($urandom_range(0, int'(Cfg.num_locks) / NumBanks - 1) * NumBanks + b);
          case ($urandom_range(
              0, 9
          ))
            0:       compl[b][r].stamp = now - $urandom_range(0, 3000);
            1, 2:    if (port_q[r].size() > 0) compl[b][r].stamp = head_stamp[r];
            default: ;
          endcase
        end

        rel_cand[b][r]        = '0;
        rel_cand[b][r].valid  = compl[b][r].valid;
        rel_cand[b][r].age    = AgeW'(input_age(now - compl[b][r].stamp));
        rel_cand[b][r].slot   = compl[b][r].slot;
        rel_cand[b][r].lock   = compl[b][r].lock;
        rel_cand[b][r].ticket = compl[b][r].ticket;
        if (!compl[b][r].valid) begin
          rel_cand[b][r]       = $bits(sau_rel_cand_t)'({$urandom(), $urandom()});
          rel_cand[b][r].valid = 1'b0;
        end
      end
    end

    if (!cmd_valid && $urandom_range(0, 39) == 0) begin
      cmd_valid    = 1'b1;
      cmd_stamp    = now - (($urandom_range(0, 9) == 0) ? $urandom_range(0, 3000) : 0);
      cmd.kind     = ($urandom_range(0, 1) == 1) ? EV_FORCE : EV_INSPECT;
      cmd.lock     = 8'($urandom_range(0, int'(Cfg.num_locks) - 1));
      cmd.expected = 8'($urandom_range(0, 255));
    end
    cmd.valid = cmd_valid;
    cmd_age   = cmd_valid ? AgeW'(input_age(now - cmd_stamp)) : AgeW'($urandom());
  endtask

  // ==========================================================================
  // Reference arbitration and checks
  // ==========================================================================
  task automatic evaluate();
    bit                       head_valid     [NumReq];
    sau_req_t                 head           [NumReq];
    sau_status_e              status         [NumReq];
    kind_e                    kind           [NumReq];
    int                       age            [NumReq];
    logic        [NumReq-1:0] ready_vector;
    logic        [NumReq-1:0] release_vector;

    // Port heads
    for (int r = 0; r < NumReq; r++) begin
      exp_ready[r]    = port_q[r].size() < Depth && !in_reset[r];
      ready_vector[r] = exp_ready[r];
      head_valid[r]   = port_q[r].size() > 0 && !in_reset[r];
      accepted[r]     = 1'b0;
      err_now[r]      = 1'b0;
      if (head_valid[r]) begin
        head[r] = port_q[r][0];
        decode(head[r].op, head[r].size64, head[r].addr, status[r], kind[r]);
        age[r] = saturate(now - head_stamp[r]);
      end
    end
    check(req_ready === ready_vector, $sformatf("ready %b, expected %b", req_ready, ready_vector));

    // Error path
    for (int r = 0; r < NumReq; r++) begin
      if (head_valid[r] && status[r] != ST_OK) begin
        err_now[r]        = 1'b1;
        err_status_now[r] = status[r];
        accepted[r]       = 1'b1;
        seen_error++;
      end
    end

    // Memory lanes, round robin from the requester after the last one
    for (int k = 0; k < NumLanes; k++) begin
      int count;

      lane_win[k] = -1;
      count       = 0;
      for (int i = 1; i <= NumReq; i++) begin
        int r;

        r = (lane_last[k] + i + NumReq) % NumReq;
        if (head_valid[r] && status[r] == ST_OK && kind[r] == KIND_MEM && lane_of(
                head[r].addr
            ) == k) begin
          count++;
          if (lane_win[k] < 0) begin
            lane_win[k] = r;
          end
        end
      end
      if (count > 1) begin
        seen_lane_contention++;
      end

      if (lane_win[k] < 0) begin
        check(lane_op[k].valid === 1'b0, $sformatf("lane %0d accepted with no candidate", k));
      end else begin
        sau_req_t q;
        int       word;

        q                     = head[lane_win[k]];
        word                  = int'(q.addr) / 8;
        accepted[lane_win[k]] = 1'b1;
        check(
            lane_op[k].valid === 1'b1
              && int'(lane_op[k].req_id) == lane_win[k]
              && lane_op[k].op === q.op
              && lane_op[k].size64 === q.size64
              && lane_op[k].upper === (!q.size64 && q.addr[2])
              && int'(lane_op[k].row) == word / NumLanes
              && lane_op[k].data === q.data
              && lane_op[k].cmp === q.cmp,
            $sformatf(
            "lane %0d: valid %b requester %0d, expected requester %0d",
            k,
            lane_op[k].valid,
            lane_op[k].req_id,
            lane_win[k]
            ));
      end
    end

    // Doorbell unit
    db_win = -1;
    for (int i = 1; i <= NumReq; i++) begin
      int r;

      r = (db_last + i + NumReq) % NumReq;
      if (db_win < 0 && head_valid[r] && status[r] == ST_OK && kind[r] == KIND_DB) begin
        db_win = r;
      end
    end
    if (db_win < 0) begin
      check(db_op.valid === 1'b0, "doorbell accepted with no candidate");
    end else begin
      accepted[db_win] = 1'b1;
      check(
          db_op.valid === 1'b1
            && int'(db_op.req_id) == db_win
            && db_op.op === head[db_win].op
            && int'(db_op.core) == (int'(head[db_win].addr) / 32) % 16
            && int'(db_op.index) == int'(head[db_win].addr) % 32
            && db_op.data === head[db_win].data,
          $sformatf(
          "doorbell: valid %b requester %0d, expected requester %0d",
          db_op.valid,
          db_op.req_id,
          db_win
          ));
    end

    // Lock banks, earliest timestamp, then requester, then completion
    release_vector = '0;
    for (int b = 0; b < NumBanks; b++) begin
      int best_age;
      int best_req;
      bit best_compl;
      int count;

      best_req   = -1;
      best_age   = -1;
      best_compl = 1'b0;
      count      = 0;

      for (int r = 0; r <= NumReq; r++) begin
        for (int c = 1; c >= 0; c--) begin
          bit candidate;
          int cand_age;

          candidate = 1'b0;
          cand_age  = 0;
          if (r == Supervisor) begin
            if (c == 0 && cmd_valid && bank_of(int'(cmd.lock)) == b) begin
              candidate = 1'b1;
              cand_age  = saturate(now - cmd_stamp);
            end
          end else if (c == 1) begin
            if (compl[b][r].valid) begin
              candidate = 1'b1;
              cand_age  = saturate(now - compl[b][r].stamp);
            end
          end else if (head_valid[r] && status[r] == ST_OK && kind[r] == KIND_LOCK && bank_of(
                  int'(head[r].addr)
              ) == b) begin
            if (head[r].op != OP_RELEASE || rel_room[r]) begin
              candidate = 1'b1;
              cand_age  = age[r];
            end else begin
              seen_release_blocked++;
            end
          end

          if (candidate) begin
            count++;
            if (cand_age == best_age) begin
              seen_age_tie++;
              if (cand_age == AgeMax) begin
                seen_saturated_tie++;
              end
              if (best_req == r) begin
                seen_compl_over_head++;
              end
            end
            // Scan order already gives lower requester, then completion
            if (cand_age > best_age) begin
              best_age   = cand_age;
              best_req   = r;
              best_compl = c == 1;
            end
          end
        end
      end

      if (count > 1) begin
        seen_bank_contention++;
      end
      if (lock_busy[b] && count > 0) begin
        seen_busy_waiting++;
      end
      if (lock_busy[b]) begin
        best_req = -1;
      end
      bank_win[b]       = best_req;
      bank_win_compl[b] = best_compl;

      if (best_req < 0) begin
        check(lock_evt[b].valid === 1'b0 && rel_pop[b] === '0, $sformatf(
              "bank %0d accepted an event, busy %b", b, lock_busy[b]));
      end else if (best_req == Supervisor) begin
        seen_cmd_accept++;
        check(
            lock_evt[b].valid === 1'b1
              && lock_evt[b].kind === cmd.kind
              && lock_evt[b].req_id === '0
              && lock_evt[b].lock === cmd.lock
              && lock_evt[b].ticket === cmd.expected
              && rel_pop[b] === '0,
            $sformatf(
            "bank %0d: expected the supervisor command, got requester %0d kind %0d",
            b,
            lock_evt[b].req_id,
            lock_evt[b].kind
            ));
      end else if (best_compl) begin
        check(
            lock_evt[b].valid === 1'b1
              && lock_evt[b].kind === EV_COMPLETE
              && int'(lock_evt[b].req_id) == best_req
              && lock_evt[b].lock === compl[b][best_req].lock
              && lock_evt[b].ticket === compl[b][best_req].ticket
              && lock_evt[b].slot === compl[b][best_req].slot
              && rel_pop[b] === NumReq'(1) << best_req,
            $sformatf(
            "bank %0d: expected completion of requester %0d, got requester %0d kind %0d",
            b,
            best_req,
            lock_evt[b].req_id,
            lock_evt[b].kind
            ));
      end else begin
        sau_event_e kind_expected;

        case (head[best_req].op)
          OP_TAKE:    kind_expected = EV_TAKE;
          OP_RELEASE: kind_expected = EV_RELEASE;
          default:    kind_expected = EV_CANCEL;
        endcase
        accepted[best_req]       = 1'b1;
        release_vector[best_req] = head[best_req].op == OP_RELEASE;
        check(
            lock_evt[b].valid === 1'b1
              && lock_evt[b].kind === kind_expected
              && int'(lock_evt[b].req_id) == best_req
              && int'(lock_evt[b].lock) == int'(head[best_req].addr)
              && rel_pop[b] === '0,
            $sformatf(
            "bank %0d: expected head of requester %0d, got requester %0d kind %0d",
            b,
            best_req,
            lock_evt[b].req_id,
            lock_evt[b].kind
            ));
      end
    end

    check(rel_accept === release_vector, $sformatf(
          "release accept %b, expected %b", rel_accept, release_vector));
    check(cmd_accept === (cmd_valid && bank_win[bank_of(int'(cmd.lock))] == Supervisor), $sformatf(
          "command accept %b", cmd_accept));

    // Error results of the previous cycle
    for (int r = 0; r < NumReq; r++) begin
      if (err_prev[r]) begin
        check(
            err[r].valid === 1'b1
              && int'(err[r].req_id) == r
              && err[r].rsp.status === err_status_prev[r]
              && err[r].rsp.data === '0,
            $sformatf(
            "error result of requester %0d: valid %b status %0h, expected %0h",
            r,
            err[r].valid,
            err[r].rsp.status,
            err_status_prev[r]
            ));
      end else begin
        check(err[r].valid === 1'b0, $sformatf("unexpected error result of requester %0d", r));
      end
    end
  endtask

  // ==========================================================================
  // Reference update at the clock edge
  // ==========================================================================
  task automatic update();
    for (int r = 0; r < NumReq; r++) begin
      bit changed;

      changed  = port_q[r].size() == 0 || accepted[r];
      taken[r] = req_valid[r] && exp_ready[r];
      if (in_reset[r]) begin
        if (port_q[r].size() > 0) begin
          seen_reset_flush++;
        end
        port_q[r].delete();
      end else begin
        if (accepted[r]) begin
          void'(port_q[r].pop_front());
        end
        if (taken[r]) begin
          port_q[r].push_back(req[r]);
        end
        if (changed && port_q[r].size() > 0) begin
          head_stamp[r] = now + 1;
        end
      end
      err_prev[r]        = err_now[r];
      err_status_prev[r] = err_status_now[r];
    end

    for (int k = 0; k < NumLanes; k++) begin
      if (lane_win[k] >= 0) begin
        lane_last[k] = lane_win[k];
      end
    end
    if (db_win >= 0) begin
      db_last = db_win;
    end

    // A lock bank is busy in the cycle after it takes a completion
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_win[b] == Supervisor) begin
        cmd_valid = 1'b0;
      end else if (bank_win[b] >= 0 && bank_win_compl[b]) begin
        compl[b][bank_win[b]].valid = 1'b0;
        if (busy_left[b] == 0) begin
          busy_left[b] = 1;
        end
      end
    end
  endtask

  task automatic reset_reference();
    for (int r = 0; r < NumReq; r++) begin
      port_q[r].delete();
      head_stamp[r] = 0;
      reset_left[r] = 0;
      taken[r]      = 1'b0;
      err_prev[r]   = 1'b0;
      req_valid[r]  = 1'b0;
    end
    for (int k = 0; k < NumLanes; k++) begin
      lane_last[k] = -1;
    end
    db_last = -1;
    for (int b = 0; b < NumBanks; b++) begin
      busy_left[b] = 0;
      lock_busy[b] = 1'b0;
      for (int r = 0; r < NumReq; r++) begin
        compl[b][r].valid = 1'b0;
      end
    end
    cmd_valid = 1'b0;
    in_reset  = '1;
    req       = '0;
    rel_room  = '0;
    rel_cand  = '0;
    cmd       = '0;
    cmd_age   = '0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic block_reset();
    reset_reference();
    rst_n = 1'b0;
    repeat (2) @(posedge clk_i);
    #1;
    rst_n = 1'b1;
  endtask

  initial begin
    bit first_cycle;

    passed = 0;
    failed = 0;
    done_o = 1'b0;
    now    = 0;
    for (int r = 0; r < NumReq; r++) begin
      load[r] = $urandom_range(20, 100);
    end

    block_reset();
    first_cycle = 1'b1;

    for (int cycle = 0; cycle < NumCycles; cycle++) begin
      // Block resets in mid-traffic
      if (cycle % ResetInterval == ResetInterval - 1) begin
        block_reset();
        first_cycle = 1'b1;
      end

      drive_inputs(first_cycle);
      first_cycle = 1'b0;

      @(negedge clk_i);
      evaluate();

      @(posedge clk_i);
      #1;
      update();
      now++;
    end

    $display("[%s] lane contention %0d, bank contention %0d, age ties %0d, saturated ties %0d",
             Name, seen_lane_contention, seen_bank_contention, seen_age_tie, seen_saturated_tie);
    $display("[%s] completion over own head %0d, commands %0d, blocked releases %0d", Name,
             seen_compl_over_head, seen_cmd_accept, seen_release_blocked);
    $display("[%s] busy with waiting events %0d, errors %0d, reset flushes %0d", Name,
             seen_busy_waiting, seen_error, seen_reset_flush);

    // Traffic must have reached every arbitration case
    check(seen_lane_contention > 0, "no lane contention");
    check(seen_bank_contention > 0, "no lock-bank contention");
    check(seen_age_tie > 0, "no age tie");
    check(seen_saturated_tie > 0, "no tie of saturated ages");
    check(seen_compl_over_head > 0, "no tie of a completion with its own port head");
    check(seen_cmd_accept > 0, "no supervisor command accepted");
    check(seen_release_blocked > 0, "no release held back by its release queue");
    check(seen_busy_waiting > 0, "no event waiting on a busy bank");
    check(seen_error > 0, "no erroneous request");
    check(seen_reset_flush > 0, "no queue flushed by a requester reset");

    $display("[%s] %0d checks passed, %0d failed", Name, passed, failed);
    passed_o = passed;
    failed_o = failed;
    done_o   = 1'b1;
  end

endmodule
