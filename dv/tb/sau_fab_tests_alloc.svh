// ============================================================================
// sau_fab_tests_alloc.svh
// Fabric test of table allocation against responses
// ============================================================================

// ============================================================================
// fab_alloc_overlap
// ============================================================================
// A request of source A, then one of source B 1 to 16 cycles later, so that
// B's handshake falls in every cycle around A's response reaching its table
// entry and the channel. Source B may be held in reset across its handshake
// and the channel may be stalled around A's response. Up to seven requests
// of a third source go first, so that A and B take higher table entries.
class test_fab_alloc_overlap extends sau_fab_test;

  typedef enum int {
    KIND_ATOMIC,
    KIND_WRITE,
    KIND_READ,
    KIND_TAKE,
    KIND_RELEASE,
    KIND_ERROR
  } kind_e;

  typedef enum int {
    MODE_PLAIN,
    MODE_RESET,
    MODE_STALL,
    MODE_RESET_STALL
  } mode_e;

  localparam int unsigned MaxGap     = 16;
  localparam int unsigned PairCount  = 4;
  localparam int unsigned SceneCount = 8;

  kind_e       scene_a [SceneCount] = '{KIND_ATOMIC, KIND_WRITE, KIND_READ, KIND_TAKE,
                                        KIND_RELEASE, KIND_ATOMIC, KIND_TAKE, KIND_ATOMIC};
  kind_e       scene_b [SceneCount] = '{KIND_ATOMIC, KIND_READ, KIND_WRITE, KIND_RELEASE,
                                        KIND_TAKE, KIND_TAKE, KIND_ATOMIC, KIND_ERROR};
  int unsigned next_tag;
  int unsigned next_lock;
  int unsigned points;
  int unsigned dropped;
  int unsigned answered;

  function new(sau_fab_env env);
    super.new(env);
  endfunction

  // ==========================================================================
  // Request builders
  // ==========================================================================
  function logic [5:0] take_tag();
    next_tag = (next_tag + 1) % NumTags;
    return 6'(next_tag);
  endfunction

  function sau_fab_item build(kind_e kind, int unsigned source, logic [11:0] word,
                              logic [7:0] lock);
    sau_fab_item item;
    bit          size64 = $urandom_range(1);
    bit          upper  = $urandom_range(1);
    logic [63:0] data   = {$urandom(), $urandom()};
    case (kind)
      KIND_ATOMIC:  item = mem(sau_op_e'($urandom_range(9)), size64, word, upper, data,
                               $urandom_range(1) ? data : {$urandom(), $urandom()});
      KIND_WRITE:   item = mem(OP_SWAP, size64, word, upper, data);
      KIND_READ:    item = mem(OP_FETCH_OR, size64, word, upper, 64'd0);
      KIND_TAKE:    item = lock_op(OP_TAKE, lock);
      KIND_RELEASE: item = lock_op(OP_RELEASE, lock);
      default: begin
        if ($urandom_range(1)) item = new(sau_op_e'(5'h0a), 1'b1, {1'b0, word, 3'b000});
        else item = new(OP_FETCH_ADD, 1'b1, {1'b0, word, 3'($urandom_range(7, 1))}, data);
      end
    endcase
    return with_tag(item, source, take_tag());
  endfunction

  function bit is_lock(kind_e kind);
    return kind inside {KIND_TAKE, KIND_RELEASE};
  endfunction

  // ==========================================================================
  // One point of the sweep
  // ==========================================================================
  task run_point(int unsigned a, int unsigned b, int unsigned other, int unsigned scene,
                 int unsigned gap, mode_e mode);
    bit          reset_b = mode inside {MODE_RESET, MODE_RESET_STALL};
    bit          stall   = mode inside {MODE_STALL, MODE_RESET_STALL};
    int unsigned fill    = $urandom_range(7);
    logic [11:0] word_a  = 12'($urandom_range(63));
    logic [11:0] word_b  = $urandom_range(1) ? word_a : 12'($urandom_range(63));
    logic [7:0]  lock    = 8'(next_lock);
    sau_fab_item fillers [$];
    sau_fab_item first;
    sau_fab_item second;
    sau_fab_item setup;
    longint      start;
    longint      first_cycle;
    longint      second_cycle;
    longint      reset_from;
    longint      reset_to;
    longint      stall_from;
    longint      stall_to;
    longint      last;

    next_lock = (next_lock + 1) % NumLocks;
    if (scene_a[scene] == KIND_RELEASE) begin
      setup = lock_op(OP_TAKE, lock);
      env.request(a, setup);
      check_ok(setup, "take before the release");
    end

    for (int i = 0; i < fill; i++) fillers.push_back(build(KIND_READ, other, 12'($urandom_range(63)), lock));
    first  = build(scene_a[scene], a, word_a, lock);
    second = build(scene_b[scene], b, word_b, lock);

    // Cycles of the schedule
    start        = env.cycle;
    first_cycle  = start + 1 + fill;
    second_cycle = first_cycle + gap;
    reset_from   = second_cycle - 1 - $urandom_range(2);
    if (reset_from < first_cycle) reset_from = first_cycle;
    reset_to     = second_cycle - 1 + $urandom_range(2);
    stall_from   = first_cycle + 5 + $urandom_range(3);
    stall_to     = stall_from + $urandom_range(6, 1) - 1;
    last         = reset_b ? reset_to : second_cycle;
    if (stall && stall_to > last) last = stall_to;

    // Drive values are planned one cycle ahead
    for (longint now = start; now <= last; now++) begin
      if (now == start) begin
        foreach (fillers[i]) env.master.injected.put(fillers[i]);
        env.master.injected.put(first);
      end
      if (now == second_cycle - 1) env.master.injected.put(second);
      if (reset_b && now == reset_from - 1) env.resets.held[b] = 1'b1;
      if (reset_b && now == reset_to) env.resets.held[b] = 1'b0;
      if (stall && now == stall_from - 1) env.ready.forced_low = 1;
      if (stall && now == stall_to) env.ready.forced_low = 0;
      env.wait_cycles(1);
    end

    // Outcome
    wait_all(fillers);
    env.wait_item(first);
    env.wait_item(second);
    if (is_lock(scene_a[scene]) || is_lock(scene_b[scene])) env.quiesce();
    wait_drained();

    check(first.hs_cycle == first_cycle && second.hs_cycle == second_cycle,
          $sformatf("cycle %0d point source %0d then %0d: handshakes planned in %0d and %0d, seen %0d and %0d",
                    env.cycle, a, b, first_cycle, second_cycle, first.hs_cycle, second.hs_cycle));
    if (reset_b) begin
      check(second.discarded && second.rsp_cycle < 0,
            $sformatf("cycle %0d %s: taken in %0d with its source in reset, expected dropped with no response, seen discarded %0b response cycle %0d",
                      env.cycle, second.image(), second.hs_cycle, second.discarded, second.rsp_cycle));
      dropped++;
    end else begin
      check_answered(second);
    end
    if (!(reset_b && a == b)) check_answered(first);
    foreach (fillers[i]) check_answered(fillers[i]);

    // With the channel open and no grant message due, each response goes
    // out in the first cycle in which it is pending
    if (mode == MODE_PLAIN && scene_a[scene] != KIND_RELEASE) begin
      check_on_time(first);
      check_on_time(second);
      foreach (fillers[i]) check_on_time(fillers[i]);
    end
    points++;
  endtask

  function void check_answered(sau_fab_item item);
    check(item.done && !item.killed && !item.discarded && item.rsp_cycle >= 0,
          $sformatf("cycle %0d %s: taken in %0d out of reset, expected one response, seen done %0b killed %0b discarded %0b response cycle %0d",
                    env.cycle, item.image(), item.hs_cycle, item.done, item.killed, item.discarded,
                    item.rsp_cycle));
    if (item.rsp_cycle >= 0) answered++;
  endfunction

  function void check_on_time(sau_fab_item item);
    check(item.rsp_cycle - item.hs_cycle == longint'(ChannelDelay),
          $sformatf("cycle %0d %s: expected on the channel %0d cycles after handshake %0d, seen in %0d",
                    env.cycle, item.image(), ChannelDelay, item.hs_cycle, item.rsp_cycle));
  endfunction

  // The model is read here only to pace the sweep. Every transfer that it
  // still owes is checked by the scoreboard.
  task wait_drained(int unsigned limit = 2000);
    int unsigned waited = 0;
    while ((env.sb.model.pending_count() != 0 || env.sb.model.table_used() != 0 ||
            !env.sources_idle()) && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    check(waited < limit,
          $sformatf("cycle %0d: %0d transfers still owed after %0d cycles:%s", env.cycle,
                    env.sb.model.pending_count(), limit, env.sb.model.pending_image()));
    env.wait_cycles(2);
  endtask

  // ==========================================================================
  // Sweep
  // ==========================================================================
  task body();
    int unsigned pick [$];
    int unsigned pair_a [PairCount];
    int unsigned pair_b [PairCount];
    int unsigned others [PairCount];

    if (!$test$plusargs("MAX_CYCLES")) env.max_cycles = 400000;
    env.master.gap_pct = 0;
    next_tag  = $urandom_range(NumTags - 1);
    next_lock = $urandom_range(NumLocks - 1);
    fork
      env.supervisor();
    join_none
    fill_words(0, 64);

    // One source alone, two sources in both orders, and one more alone
    for (int s = 0; s < NumSources; s++) pick.push_back(s);
    pick.shuffle();
    pair_a = '{pick[0], pick[1], pick[2], pick[3]};
    pair_b = '{pick[0], pick[2], pick[1], pick[3]};
    others = '{pick[4], pick[5], pick[5], pick[6]};

    for (int mode = MODE_PLAIN; mode <= MODE_RESET_STALL; mode++) begin
      for (int pair = 0; pair < PairCount; pair++) begin
        for (int scene = 0; scene < SceneCount; scene++) begin
          for (int gap = 1; gap <= MaxGap; gap++) begin
            run_point(pair_a[pair], pair_b[pair], others[pair], scene, gap, mode_e'(mode));
          end
        end
      end
    end

    env.quiesce();
    check_balanced();
    $display("fab_alloc_overlap: %0d points, %0d responses, %0d requests dropped in reset",
             points, answered, dropped);
  endtask

endclass
