// ============================================================================
// tb_fairness.sv
// Unit testbench for the fairness monitor
// ============================================================================
module tb_fairness #(
  parameter bit          FullSize     = 1'b0,
  parameter int unsigned RandomCycles = 20000
);
  import sau_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  function automatic sau_cfg_t make_cfg();
    sau_cfg_t cfg;
    cfg = SauClusterCfg;
    if (!FullSize) begin
      cfg.num_req          = 4;
      cfg.num_cores        = 4;
      cfg.num_locks        = 8;
      cfg.num_lock_banks   = 2;
      cfg.event_fifo_depth = 4;
    end
    return cfg;
  endfunction

  localparam sau_cfg_t Cfg = make_cfg();

  localparam int unsigned NumReq = Cfg.num_req;
  localparam int unsigned NumLocks = Cfg.num_locks;
  localparam int unsigned NumClasses = Cfg.num_classes;
  localparam int unsigned Depth = Cfg.event_fifo_depth;
  localparam int unsigned NumItems = NumReq + NumLocks;
  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam int unsigned ClassW = 2;
  localparam int unsigned MaxReports = 20;

  typedef logic [StampW-1:0] stamp_t;
  typedef logic [31:0] word_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                         clk;
  logic                                         rst_n;
  stamp_t                                       stamp;
  sau_wait_entry_t [    NumReq-1:0]             wait_entry;
  sau_lock_entry_t [  NumLocks-1:0]             lock_table;
  logic            [  NumLocks-1:0][ClassW-1:0] class_map;
  word_t           [NumClasses-1:0]             wait_limit;
  word_t           [NumClasses-1:0]             hold_limit;
  logic                                         starve;
  logic                                         event_valid;
  logic            [   LockIdW-1:0]             event_lock;
  logic            [   TicketW-1:0]             event_ticket;
  logic            [    ReqIdW-1:0]             event_req;
  logic                                         event_hold;
  word_t                                        event_length;
  logic                                         event_pop;
  logic            [    LevelW-1:0]             event_level;
  logic                                         event_logged;
  word_t           [NumClasses-1:0]             class_events;
  word_t                                        reflagged;

  sau_fairness #(
    .Cfg(Cfg)
  ) u_fairness (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .stamp_i       (stamp),
    .wait_entry_i  (wait_entry),
    .lock_table_i  (lock_table),
    .class_map_i   (class_map),
    .wait_limit_i  (wait_limit),
    .hold_limit_i  (hold_limit),
    .starve_o      (starve),
    .event_valid_o (event_valid),
    .event_lock_o  (event_lock),
    .event_ticket_o(event_ticket),
    .event_req_o   (event_req),
    .event_hold_o  (event_hold),
    .event_length_o(event_length),
    .event_pop_i   (event_pop),
    .event_level_o (event_level),
    .event_logged_o(event_logged),
    .class_events_o(class_events),
    .reflagged_o   (reflagged)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  int unsigned passed;
  int unsigned failed;
  int          cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxReports) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // ==========================================================================
  // Drive state
  // ==========================================================================
  // The tables as the waiter and the lock banks would register them, with
  // the cycles in which each wait and hold started.
  sau_wait_entry_t              d_wait      [    NumReq];
  sau_lock_entry_t              d_lock      [  NumLocks];
  int                           wait_start  [    NumReq];
  int                           hold_grant  [  NumLocks];
  logic            [ClassW-1:0] d_map       [  NumLocks];
  word_t                        d_wait_limit[NumClasses];
  word_t                        d_hold_limit[NumClasses];
  bit                           d_pop;
  stamp_t                       stamp_base;
  int                           reset_cycle;

  function automatic stamp_t stamp_of(int c);
    return stamp_base + stamp_t'(c - reset_cycle);
  endfunction

  // Calls below act on the next cycle that tick runs: a wait set now is
  // WAITING from that cycle, so it started in the cycle before it.
  function automatic void start_wait(int r, int lock, int ticket);
    d_wait[r].state  = WAIT_WAITING;
    d_wait[r].lock   = LockIdW'(lock);
    d_wait[r].ticket = TicketW'(ticket);
    wait_start[r]    = cycle - 1;
  endfunction

  function automatic void grant_wait(int r);
    d_wait[r].state = WAIT_FREE;
  endfunction

  function automatic void cancel_wait(int r, bit keep_busy);
    d_wait[r].state = keep_busy ? WAIT_CANCELED : WAIT_FREE;
  endfunction

  function automatic void grant_lock(int l, int owner, int serving);
    d_lock[l].state      = LOCK_HELD;
    d_lock[l].owner      = ReqIdW'(owner);
    d_lock[l].serving    = TicketW'(serving);
    d_lock[l].next       = TicketW'(serving + 1);
    d_lock[l].hold_start = stamp_of(cycle - 1);
    hold_grant[l]        = cycle - 1;
  endfunction

  function automatic void release_lock(int l);
    d_lock[l].state = LOCK_RELEASING;
  endfunction

  function automatic void free_lock(int l);
    d_lock[l].state = LOCK_FREE;
    d_lock[l].owner = '0;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Written from the specification: a wait or hold is flagged in the first
  // cycle c in progress whose length exceeds the limit of its class as the
  // registers held it in c - 1, once per wait or hold. starve_o follows in
  // c + 1. A flag captures its event into the record of its requester (wait)
  // or lock (hold) unless that record is still pending, which counts as a
  // reflag. A pending record competes from the cycle after its capture, and
  // one record per cycle enters the FIFO, waits before holds, lowest number
  // first, while the FIFO level at the start of the cycle leaves room.
  // CLASS_EVENTS and REFLAGGED take a flag of cycle c at the end of c + 2.
  typedef struct {
    bit     hold;
    int     lock;
    int     ticket;
    int     req;
    longint length;
  } event_t;

  bit          m_wait_flagged  [    NumReq];
  bit          m_hold_flagged  [  NumLocks];
  bit          m_pending       [  NumItems];
  event_t      m_record        [  NumItems];
  event_t      m_fifo          [         $];
  int unsigned m_map_prior     [  NumLocks];
  longint      m_wait_prior    [NumClasses];
  longint      m_hold_prior    [NumClasses];
  bit          m_starve;
  word_t       m_reflagged;
  word_t       m_class_events  [NumClasses];
  int unsigned m_reflag_late   [         3];
  int unsigned m_class_late    [         3] [NumClasses];

  // Statistics
  int unsigned flags_seen;
  int unsigned reflags_seen;
  int unsigned entered;
  int unsigned last_flag_cycle;

  function automatic void model_reset();
    m_fifo.delete();
    m_starve    = 1'b0;
    m_reflagged = '0;
    for (int d = 0; d < 3; d++) begin
      m_reflag_late[d] = 0;
      for (int k = 0; k < NumClasses; k++) begin
        m_class_late[d][k] = 0;
      end
    end
    for (int k = 0; k < NumClasses; k++) begin
      m_class_events[k] = '0;
      m_wait_prior[k]   = 0;
      m_hold_prior[k]   = 0;
    end
    for (int i = 0; i < NumItems; i++) begin
      m_pending[i] = 1'b0;
    end
    for (int r = 0; r < NumReq; r++) begin
      m_wait_flagged[r] = 1'b0;
    end
    for (int l = 0; l < NumLocks; l++) begin
      m_hold_flagged[l] = 1'b0;
      m_map_prior[l]    = 0;
    end
  endfunction

  function automatic int lowest_pending();
    for (int i = 0; i < NumItems; i++) begin
      if (m_pending[i]) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit model_push_now();
    return lowest_pending() >= 0 && m_fifo.size() < Depth;
  endfunction

  function automatic void log_flag(int index, event_t ev, int unsigned cls, bit pending_start);
    flags_seen++;
    last_flag_cycle = cycle;
    if (pending_start) begin
      m_reflag_late[0]++;
      reflags_seen++;
    end else begin
      m_record[index]  = ev;
      m_pending[index] = 1'b1;
      m_class_late[0][cls]++;
    end
  endfunction

  // One cycle, from the inputs of the cycle to the state at its end
  function automatic void model_step();
    int     pick;
    bit     any_flag;
    bit     pending_start[NumItems];
    event_t ev;

    pick          = model_push_now() ? lowest_pending() : -1;
    pending_start = m_pending;
    any_flag      = 1'b0;

    for (int r = 0; r < NumReq; r++) begin
      if (d_wait[r].state != WAIT_WAITING) begin
        m_wait_flagged[r] = 1'b0;
      end else begin
        int unsigned cls;
        longint      length;
        cls    = m_map_prior[d_wait[r].lock];
        length = longint'(cycle - wait_start[r]);
        if (!m_wait_flagged[r] && length > m_wait_prior[cls]) begin
          m_wait_flagged[r] = 1'b1;
          any_flag = 1'b1;
          ev = '{
            hold: 1'b0,
            lock: int'(d_wait[r].lock),
            ticket: int'(d_wait[r].ticket),
            req: r,
            length: length
          };
          log_flag(r, ev, cls, pending_start[r]);
        end
      end
    end

    for (int l = 0; l < NumLocks; l++) begin
      if (d_lock[l].state != LOCK_HELD) begin
        m_hold_flagged[l] = 1'b0;
      end else begin
        int unsigned cls;
        longint      length;
        cls    = m_map_prior[l];
        length = longint'(cycle - hold_grant[l]);
        if (!m_hold_flagged[l] && length > m_hold_prior[cls]) begin
          m_hold_flagged[l] = 1'b1;
          any_flag = 1'b1;
          ev = '{
            hold: 1'b1,
            lock: l,
            ticket: int'(d_lock[l].serving),
            req: int'(d_lock[l].owner),
            length: length
          };
          log_flag(NumReq + l, ev, cls, pending_start[NumReq+l]);
        end
      end
    end

    if (d_pop && m_fifo.size() != 0) begin
      void'(m_fifo.pop_front());
    end
    if (pick >= 0) begin
      m_fifo.push_back(m_record[pick]);
      m_pending[pick] = 1'b0;
      entered++;
    end

    // Counters: the flags of two cycles ago land now
    m_reflagged += word_t'(m_reflag_late[2]);
    m_reflag_late[2] = m_reflag_late[1];
    m_reflag_late[1] = m_reflag_late[0];
    m_reflag_late[0] = 0;
    for (int k = 0; k < NumClasses; k++) begin
      m_class_events[k] += word_t'(m_class_late[2][k]);
      m_class_late[2][k] = m_class_late[1][k];
      m_class_late[1][k] = m_class_late[0][k];
      m_class_late[0][k] = 0;
    end

    m_starve = any_flag;
    for (int k = 0; k < NumClasses; k++) begin
      m_wait_prior[k] = longint'(d_wait_limit[k]);
      m_hold_prior[k] = longint'(d_hold_limit[k]);
    end
    for (int l = 0; l < NumLocks; l++) begin
      m_map_prior[l] = d_map[l];
    end
  endfunction

  // ==========================================================================
  // Cycle engine
  // ==========================================================================
  function automatic void compare_outputs();
    bit ok;

    check(starve === m_starve, $sformatf("starve_o %b, expected %b", starve, m_starve));
    check(event_level === LevelW'(m_fifo.size()), $sformatf(
          "event level %0d, expected %0d", event_level, m_fifo.size()));
    check(event_valid === (m_fifo.size() != 0), "event valid");
    check(event_logged === model_push_now(), $sformatf(
          "event logged %b, expected %b", event_logged, model_push_now()));
    if (m_fifo.size() != 0) begin
      event_t head;
      head = m_fifo[0];
      ok = (event_hold === head.hold) && (event_lock === LockIdW'(head.lock)) &&
           (event_ticket === TicketW'(head.ticket)) && (event_req === ReqIdW'(head.req)) &&
           (event_length === word_t'(head.length));
      check(ok, $sformatf(
            "head %s lock %0d ticket %0d req %0d length %0d, expected %s %0d %0d %0d %0d",
            event_hold ? "hold" : "wait",
            event_lock,
            event_ticket,
            event_req,
            event_length,
            head.hold ? "hold" : "wait",
            head.lock,
            head.ticket,
            head.req,
            head.length
            ));
    end
    check(reflagged === m_reflagged, $sformatf("REFLAGGED %0d, expected %0d", reflagged, m_reflagged
          ));
    ok = 1'b1;
    for (int k = 0; k < NumClasses; k++) begin
      ok &= class_events[k] === m_class_events[k];
    end
    check(ok, "CLASS_EVENTS");
  endfunction

  function automatic void apply_inputs();
    stamp = stamp_of(cycle);
    for (int r = 0; r < NumReq; r++) begin
      wait_entry[r] = d_wait[r];
    end
    for (int l = 0; l < NumLocks; l++) begin
      lock_table[l] = d_lock[l];
      class_map[l]  = d_map[l];
    end
    for (int k = 0; k < NumClasses; k++) begin
      wait_limit[k] = d_wait_limit[k];
      hold_limit[k] = d_hold_limit[k];
    end
    event_pop = d_pop;
  endfunction

  // One process runs every cycle, so the model is built once.
  event tick_start;
  event tick_end;

  always begin
    @(tick_start);
    apply_inputs();
    #1;
    compare_outputs();
    model_step();
    d_pop = 1'b0;
    @(negedge clk);
    cycle++;
    ->tick_end;
  end

  // Runs one cycle with the drive values; the pop lasts one cycle.
  task automatic tick();
    ->tick_start;
    @(tick_end);
  endtask

  task automatic idle(int n);
    repeat (n) tick();
  endtask

  task automatic block_reset(stamp_t base);
    rst_n      = 1'b0;
    stamp_base = base;
    d_pop      = 1'b0;
    for (int r = 0; r < NumReq; r++) begin
      d_wait[r] = '0;
    end
    for (int l = 0; l < NumLocks; l++) begin
      d_lock[l] = '0;
      d_map[l]  = '0;
    end
    for (int k = 0; k < NumClasses; k++) begin
      d_wait_limit[k] = '0;
      d_hold_limit[k] = '0;
    end
    reset_cycle = cycle + 3;
    apply_inputs();
    model_reset();
    repeat (3) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    // Both tables leave reset FREE, so nothing starts before the cycle after.
    tick();
  endtask

  function automatic void set_limits(word_t wait_value, word_t hold_value);
    for (int k = 0; k < NumClasses; k++) begin
      d_wait_limit[k] = wait_value;
      d_hold_limit[k] = hold_value;
    end
  endfunction

  // Pops one event per cycle until the FIFO and the records are empty
  task automatic drain_events();
    int guard;
    guard = 0;
    while ((m_fifo.size() != 0 || lowest_pending() >= 0) && guard < 4 * NumItems + 64) begin
      d_pop = m_fifo.size() != 0;
      tick();
      guard++;
    end
    check(m_fifo.size() == 0 && lowest_pending() < 0, "drain: events left behind");
  endtask

  task automatic quiet();
    for (int r = 0; r < NumReq; r++) begin
      d_wait[r].state = WAIT_FREE;
    end
    for (int l = 0; l < NumLocks; l++) begin
      free_lock(l);
    end
    tick();
    drain_events();
    idle(2);
  endtask

  // Runs until the cycle numbered target is the next one to run
  task automatic run_to(int target);
    while (cycle < target) tick();
  endtask

  // Checks starve_o against a cycle worked out in the test. It comes from a
  // register, so it is settled between cycles.
  task automatic expect_starve_only_at(int target, int until_cycle, string what);
    bit seen;
    seen = 1'b0;
    while (cycle < until_cycle) begin
      if (cycle == target) begin
        check(starve === 1'b1, {what, ": starve_o missing"});
        seen = 1'b1;
      end else begin
        check(starve === 1'b0, $sformatf("%s: starve_o in cycle %0d", what, cycle));
      end
      tick();
    end
    if (target >= 0) begin
      check(seen, {what, ": flag cycle never reached"});
    end
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================
  function automatic int lock_of_class(int k, int nth);
    return (nth * NumClasses + k) % NumLocks;
  endfunction

  function automatic void map_by_lock_number();
    for (int l = 0; l < NumLocks; l++) begin
      d_map[l] = ClassW'(l % NumClasses);
    end
  endfunction

  // Waits in every class, flag cycle x + limit + 1
  task automatic test_wait_classes();
    int x;
    int lock;
    int r;
    int limit;

    map_by_lock_number();
    for (int k = 0; k < NumClasses; k++) begin
      d_wait_limit[k] = word_t'(4 + 3 * k);
      d_hold_limit[k] = 32'hffff_ffff;
    end
    idle(2);
    for (int k = 0; k < NumClasses; k++) begin
      r     = k % NumReq;
      lock  = lock_of_class(k, 1);
      limit = 4 + 3 * k;
      start_wait(r, lock, 17 + k);
      x = cycle - 1;
      expect_starve_only_at(x + limit + 2, x + limit + 8, $sformatf("wait class %0d", k));
      check(
        event_valid && !event_hold && event_lock == LockIdW'(lock) &&
            event_ticket == TicketW'(17 + k) && event_req == ReqIdW'(r) &&
            event_length == word_t'(limit + 1),
        $sformatf("wait class %0d: event", k));
      grant_wait(r);
      drain_events();
    end
  endtask

  // Holds in every class, flag cycle h + limit + 1
  task automatic test_hold_classes();
    int h;
    int lock;
    int limit;

    map_by_lock_number();
    for (int k = 0; k < NumClasses; k++) begin
      d_wait_limit[k] = 32'hffff_ffff;
      d_hold_limit[k] = word_t'(6 + 2 * k);
    end
    idle(2);
    for (int k = 0; k < NumClasses; k++) begin
      lock  = lock_of_class(k, 0);
      limit = 6 + 2 * k;
      grant_lock(lock, k % NumReq, 40 + k);
      h = cycle - 1;
      expect_starve_only_at(h + limit + 2, h + limit + 8, $sformatf("hold class %0d", k));
      check(
        event_valid && event_hold && event_lock == LockIdW'(lock) &&
            event_ticket == TicketW'(40 + k) && event_req == ReqIdW'(k % NumReq) &&
            event_length == word_t'(limit + 1),
        $sformatf("hold class %0d: event", k));
      release_lock(lock);
      tick();
      free_lock(lock);
      drain_events();
    end
  endtask

  // Counters show a flag of cycle c from c + 3. A wait and a hold flag in
  // the same cycle c = x + limit + 1 and a second wait one cycle later.
  task automatic test_counter_cycles();
    int    x;
    int    flag_cycle;
    int    limit;
    word_t start_count[NumClasses];

    limit = 5;
    map_by_lock_number();
    set_limits(word_t'(limit), word_t'(limit));
    idle(2);
    for (int k = 0; k < NumClasses; k++) begin
      start_count[k] = class_events[k];
    end

    start_wait(0, lock_of_class(1, 0), 11);
    grant_lock(lock_of_class(2, 0), 1, 12);
    x = cycle - 1;
    tick();
    start_wait(1, lock_of_class(1, 1), 13);
    flag_cycle = x + limit + 1;

    run_to(flag_cycle + 2);
    check(class_events[1] == start_count[1] && class_events[2] == start_count[2],
          "counter cycles: nothing counted in c + 2");
    tick();
    check(class_events[1] == start_count[1] + 1 && class_events[2] == start_count[2] + 1,
          "counter cycles: wait and hold counted in c + 3");
    tick();
    check(class_events[1] == start_count[1] + 2 && class_events[2] == start_count[2] + 1,
          "counter cycles: second wait counted one cycle later");
    check(class_events[0] == start_count[0] && class_events[3] == start_count[3],
          "counter cycles: other classes unchanged");
    quiet();
  endtask

  // A wait or hold ending in its exceeding cycle is flagged; one cycle
  // earlier it is not.
  task automatic test_boundaries();
    int x;
    int limit;

    limit = 9;
    set_limits(word_t'(limit), word_t'(limit));
    map_by_lock_number();
    idle(2);

    // Wait granted in x + limit + 1
    start_wait(0, 3, 5);
    x = cycle - 1;
    run_to(x + limit + 2);
    grant_wait(0);
    expect_starve_only_at(x + limit + 2, x + limit + 6, "wait ends in its flag cycle");
    drain_events();

    // Wait granted in x + limit
    start_wait(0, 3, 6);
    x = cycle - 1;
    run_to(x + limit + 1);
    grant_wait(0);
    expect_starve_only_at(-1, x + limit + 6, "wait ends the cycle before");

    // Cancel with a busy canceled record in x + limit + 1
    start_wait(1, 2, 7);
    x = cycle - 1;
    run_to(x + limit + 2);
    cancel_wait(1, 1'b1);
    expect_starve_only_at(x + limit + 2, x + limit + 6, "cancel in the flag cycle");
    cancel_wait(1, 1'b0);
    drain_events();

    // Hold released in h + limit + 1
    grant_lock(4, 2, 9);
    x = cycle - 1;
    run_to(x + limit + 2);
    release_lock(4);
    expect_starve_only_at(x + limit + 2, x + limit + 6, "hold ends in its flag cycle");
    free_lock(4);
    drain_events();

    // Hold released in h + limit
    grant_lock(4, 2, 10);
    x = cycle - 1;
    run_to(x + limit + 1);
    release_lock(4);
    expect_starve_only_at(-1, x + limit + 6, "hold ends the cycle before");
    free_lock(4);
    tick();

    // Released hold followed at once by the next grant
    grant_lock(5, 1, 20);
    x = cycle - 1;
    run_to(x + 4);
    release_lock(5);
    tick();
    grant_lock(5, 3, 21);
    x = cycle - 1;
    expect_starve_only_at(x + limit + 2, x + limit + 6, "hold after a release");
    release_lock(5);
    tick();
    free_lock(5);
    drain_events();
  endtask

  // Canceled waits are never flagged, however long the entry stays busy.
  task automatic test_cancel();
    int x;

    set_limits(12, 32'hffff_ffff);
    idle(2);
    start_wait(2, 1, 3);
    start_wait(3 % NumReq, 6, 4);
    x = cycle - 1;
    run_to(x + 6);
    cancel_wait(2, 1'b1);
    cancel_wait(3 % NumReq, 1'b0);
    expect_starve_only_at(-1, x + 40, "canceled waits");
    cancel_wait(2, 1'b0);
    tick();
    check(reflagged == 0 && m_fifo.size() == 0, "canceled waits: nothing logged");
  endtask

  // The limit follows register writes: the flag uses the limit of the cycle
  // before, so a write that lands in the flag cycle comes too late.
  task automatic test_limit_change();
    int x;

    map_by_lock_number();
    set_limits(20, 32'hffff_ffff);
    idle(2);

    // Lowered below the length: flagged at once with the length reached
    start_wait(1, 1, 30);
    x = cycle - 1;
    run_to(x + 10);
    d_wait_limit[1] = 5;
    expect_starve_only_at(x + 12, x + 16, "lowered limit");
    check(event_valid && event_length == word_t'(11), "lowered limit: length at the flag");
    grant_wait(1);
    drain_events();
    d_wait_limit[1] = 20;

    // Raised one cycle before the flag cycle: postponed
    d_wait_limit[2] = 8;
    idle(2);
    start_wait(1, 2, 31);
    x = cycle - 1;
    run_to(x + 8);
    d_wait_limit[2] = 15;
    expect_starve_only_at(x + 17, x + 20, "raised limit");
    grant_wait(1);
    drain_events();

    // Raised in the flag cycle: too late
    d_wait_limit[2] = 8;
    idle(2);
    start_wait(1, 2, 32);
    x = cycle - 1;
    run_to(x + 9);
    d_wait_limit[2] = 15;
    expect_starve_only_at(x + 10, x + 14, "raised in the flag cycle");
    grant_wait(1);
    drain_events();

    // Class changed while holding: the new class gives the limit
    d_hold_limit[0] = 30;
    d_hold_limit[3] = 4;
    d_map[0]        = 2'd0;
    idle(2);
    grant_lock(0, 2, 7);
    x = cycle - 1;
    run_to(x + 3);
    d_map[0] = 2'd3;
    expect_starve_only_at(x + 6, x + 10, "class change");
    check(class_events[3] == m_class_events[3] && m_class_events[3] != 0,
          "class change: counted in the new class");
    release_lock(0);
    tick();
    free_lock(0);
    drain_events();
    map_by_lock_number();
    set_limits(20, 32'hffff_ffff);
  endtask

  // A zero limit flags a wait or hold in its first cycle.
  task automatic test_zero_limit();
    int x;

    set_limits(0, 0);
    idle(2);
    start_wait(0, 2, 1);
    grant_lock(7 % NumLocks, 1, 2);
    x = cycle - 1;
    expect_starve_only_at(x + 2, x + 6, "zero limit");
    check(m_class_events[0] + m_class_events[1] + m_class_events[2] + m_class_events[3] >= 2,
          "zero limit: both captured");
    quiet();
    set_limits(20, 20);
  endtask

  // More flags than the FIFO holds, popped slowly; then a record that waits
  // for the FIFO while its requester starts another wait.
  task automatic test_burst();
    int x;

    map_by_lock_number();
    set_limits(6, 6);
    idle(2);
    for (int r = 0; r < NumReq; r++) begin
      start_wait(r, (r * 3) % NumLocks, 100 + r);
    end
    for (int l = 0; l < NumLocks; l++) begin
      grant_lock(l, l % NumReq, 200 + l);
    end
    x = cycle - 1;
    run_to(x + 7 + 2 + Depth + 4);
    check(event_level == LevelW'(Depth), "burst: FIFO full");
    check(m_fifo[0].req == 0 && !m_fifo[0].hold, "burst: lowest requester first");

    // The last requester's wait and the last lock's hold end and new ones
    // begin while their first records may still be pending.
    grant_wait(NumReq - 1);
    release_lock(NumLocks - 1);
    tick();
    start_wait(NumReq - 1, NumLocks - 1, 250);
    grant_lock(NumLocks - 1, 0, 251);
    idle(3);
    check(m_pending[NumItems-1], "burst: last hold record still pending");

    // Slow pops; the new wait passes its limit while the old record waits.
    for (int i = 0; i < NumItems + 4; i++) begin
      d_pop = 1'b1;
      tick();
      idle(12);
    end
    check(reflags_seen != 0, "burst: a flag found its record pending");
    for (int r = 0; r < NumReq; r++) begin
      grant_wait(r);
    end
    for (int l = 0; l < NumLocks; l++) begin
      release_lock(l);
    end
    tick();
    quiet();
    set_limits(20, 20);
  endtask

  // The captured record keeps the first wait when the entry is reused.
  task automatic test_reuse();
    int    x;
    int    r;
    word_t start_count;

    r = NumReq - 1;
    map_by_lock_number();
    set_limits(3, 32'hffff_ffff);
    idle(2);

    // Fill the FIFO with other requesters' waits
    for (int i = 0; i < Depth; i++) begin
      start_wait(i % (NumReq - 1), i % NumLocks, 60 + i);
      tick();
      idle(6);
      grant_wait(i % (NumReq - 1));
      tick();
    end
    check(event_level == LevelW'(Depth), "reuse: FIFO full");

    start_wait(r, 1, 77);
    x = cycle - 1;
    run_to(x + 6);
    grant_wait(r);
    tick();
    start_wait(r, 2, 78);
    x           = cycle - 1;
    start_count = reflagged;

    // Limit 3, so the flag cycle c is x + 4
    run_to(x + 4 + 2);
    check(reflagged == start_count, "reuse: REFLAGGED unchanged in c + 2");
    tick();
    check(reflagged == start_count + 1, "reuse: REFLAGGED counts the flag in c + 3");
    run_to(x + 9);
    check(m_pending[r] && m_record[r].lock == 1 && m_record[r].ticket == 77,
          "reuse: model keeps the first wait");
    check(reflags_seen != 0, "reuse: second wait reflagged");
    while (m_fifo.size() != 0 && !(m_fifo[0].req == r && !m_fifo[0].hold)) begin
      d_pop = 1'b1;
      tick();
    end
    check(
      event_valid && event_req == ReqIdW'(r) && event_lock == 8'd1 && event_ticket == 8'd77 &&
          event_length == 32'd4,
      "reuse: logged event is the first wait");
    grant_wait(r);
    quiet();
  endtask

  // Waits and holds across the wrap of the stamp. The stamp starts close to
  // its wrap here, which only this test does.
  task automatic test_wrap();
    int x;
    int target;

    block_reset(32'hffff_ffd0);
    map_by_lock_number();
    for (int k = 0; k < NumClasses; k++) begin
      d_wait_limit[k] = word_t'(44 + k);
      d_hold_limit[k] = word_t'(48 + k);
    end
    idle(1);

    // Wait flags in the cycles of stamps fffffffe to 1, hold flags after
    for (int r = 0; r < NumReq && r < NumClasses; r++) begin
      start_wait(r, lock_of_class(r, 0), r);
    end
    for (int k = 0; k < NumClasses; k++) begin
      grant_lock(lock_of_class(k, 1), k % NumReq, 9);
    end
    x = cycle - 1;
    target = x + 44 + 2;
    check(stamp_of(target - 1) == 32'hffff_fffe, "wrap: first flag in stamp fffffffe");
    for (int i = 0; i < 2 * NumClasses; i++) begin
      expect_starve_only_at(target + i, target + i + 1, $sformatf("wrap: flag %0d", i));
    end
    expect_starve_only_at(-1, target + 2 * NumClasses + 4, "wrap: no flag after");
    run_to(x + 60);
    for (int r = 0; r < NumReq; r++) begin
      grant_wait(r);
    end
    quiet();

    // A limit lowered after the wrap, below the stamp itself, flags a wait
    // and a hold that both started before the wrap.
    block_reset(32'hffff_fff0);
    map_by_lock_number();
    set_limits(100, 100);
    idle(1);
    start_wait(0, lock_of_class(0, 0), 21);
    grant_lock(lock_of_class(0, 1), 1, 22);
    x      = cycle - 1;
    target = reset_cycle + int'(stamp_t'(32) - stamp_base);
    run_to(target);
    d_wait_limit[0] = 20;
    d_hold_limit[0] = 20;
    expect_starve_only_at(target + 2, target + 8, "wrap: lowered limit");
    check(event_valid && !event_hold && event_length == word_t'(target + 1 - x),
          "wrap: lowered limit, length at the flag");
    grant_wait(0);
    quiet();

    // Random traffic through the next wrap
    block_reset(32'hffff_fe00);
    map_by_lock_number();
    set_limits(10, 15);
    for (int i = 0; i < 1024; i++) begin
      random_step(60);
    end
    check(flags_seen != 0, "wrap: flags around the wrap");
    quiet();
  endtask

  // ==========================================================================
  // Random test
  // ==========================================================================
  // One cycle of random waits, holds, register writes and pops
  task automatic random_step(int unsigned pop_rate);
    for (int r = 0; r < NumReq; r++) begin
      unique case (d_wait[r].state)
        WAIT_FREE: begin
          if ($urandom_range(0, 7) == 0) begin
            start_wait(r, $urandom_range(0, NumLocks - 1), $urandom_range(0, 255));
          end
        end
        WAIT_WAITING: begin
          if ($urandom_range(0, 19) == 0) begin
            unique case ($urandom_range(
              0, 2
            ))
              0: grant_wait(r);
              1: cancel_wait(r, 1'b0);
              default: cancel_wait(r, 1'b1);
            endcase
          end
        end
        default: begin
          if ($urandom_range(0, 3) == 0) begin
            cancel_wait(r, 1'b0);
          end
        end
      endcase
    end

    for (int l = 0; l < NumLocks; l++) begin
      unique case (d_lock[l].state)
        LOCK_FREE: begin
          if ($urandom_range(0, 9) == 0) begin
            grant_lock(l, $urandom_range(0, NumReq - 1), $urandom_range(0, 255));
          end
        end
        LOCK_HELD: begin
          if ($urandom_range(0, 24) == 0) begin
            release_lock(l);
          end
        end
        default: begin
          if ($urandom_range(0, 3) == 0) begin
            if ($urandom_range(0, 1) == 0) begin
              free_lock(l);
            end else begin
              grant_lock(l, $urandom_range(0, NumReq - 1), d_lock[l].serving + 1);
            end
          end
        end
      endcase
    end

    // Register writes
    if ($urandom_range(0, 59) == 0) begin
      d_wait_limit[$urandom_range(0, NumClasses-1)] = $urandom_range(0, 30);
    end
    if ($urandom_range(0, 59) == 0) begin
      d_hold_limit[$urandom_range(0, NumClasses-1)] = $urandom_range(0, 40);
    end
    if ($urandom_range(0, 79) == 0) begin
      d_map[$urandom_range(0, NumLocks-1)] = ClassW'($urandom_range(0, NumClasses - 1));
    end

    d_pop = $urandom_range(1, 100) <= pop_rate;
    tick();
  endtask

  task automatic test_random(int cycles);
    int unsigned pop_rate;
    int unsigned flags_before;

    flags_before = flags_seen;
    map_by_lock_number();
    set_limits(10, 15);
    pop_rate = 50;
    for (int i = 0; i < cycles; i++) begin
      // Software reads in phases, from eager to absent
      if ($urandom_range(0, 499) == 0) begin
        pop_rate = $urandom_range(0, 100);
      end
      random_step(pop_rate);
    end
    check(flags_seen - flags_before > cycles / 50, "random: too few flags");
    $display("random: %0d flags, %0d reflags, %0d events entered", flags_seen - flags_before,
             reflags_seen, entered);
    quiet();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    passed       = 0;
    failed       = 0;
    cycle        = 0;
    flags_seen   = 0;
    reflags_seen = 0;
    entered      = 0;
    rst_n        = 1'b0;
    @(negedge clk);

    block_reset('0);
    idle(3);
    test_wait_classes();
    test_hold_classes();
    test_counter_cycles();
    test_boundaries();
    test_cancel();
    test_limit_change();
    test_zero_limit();
    test_burst();
    test_reuse();
    test_random(RandomCycles);
    test_wrap();
    block_reset('0);
    idle(2);
    test_random(RandomCycles / 4);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "fairness unit test failed");
    end
    $finish;
  end

endmodule
