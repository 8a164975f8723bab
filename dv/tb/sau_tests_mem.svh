// ============================================================================
// sau_tests_mem.svh
// Same-word forwarding tests of the memory lanes
// ============================================================================

  // ==========================================================================
  // Memory schedule
  // ==========================================================================
  // Operation sizes on a word
  localparam int unsigned KindWord  = 0;
  localparam int unsigned KindLow   = 1;
  localparam int unsigned KindHigh  = 2;
  localparam int unsigned KindCount = 3;

  // Operand choice of a slot
  localparam int unsigned ModeRandom = 0;
  localparam int unsigned ModeInit   = 1;
  localparam int unsigned ModeRead   = 2;

  // Distances in lane acceptance cycles, the last bin holding 5 or more
  localparam int unsigned DistanceBins = 5;

  // Memory opcodes, OP_FETCH_ADD to OP_UMAX, and the four of them that compare
  localparam int unsigned MemOps     = 10;
  localparam int unsigned CompareOps = 4;

  // One memory operation with the acceptance and response the test expects
  class mem_step;
    sau_item     item;
    int unsigned port;
    int unsigned word;
    int unsigned kind;
    longint      accept;
    bit          answered;
    bit          known;
    logic [63:0] old_value;
  endclass

  // Operation planned on a lane, issued offset cycles after the plan starts
  typedef struct {
    int unsigned offset;
    int unsigned word;
    sau_op_e     op;
    int unsigned kind;
    int unsigned mode;
  } mem_slot_t;

  // ==========================================================================
  // Base of the memory tests
  // ==========================================================================
  // Every operation goes to a port with nothing else queued and to a lane
  // with no other head in its cycle, so it is accepted 3 cycles after the
  // send and answered 4 cycles later. The test keeps its own copy of every
  // word, updated in that order with the operation semantics, and checks
  // each returned old value against it; the scoreboard checks the same
  // responses against the reference model.
  class mem_test extends sau_test;

    localparam int unsigned SendToAccept = 3;
    localparam int unsigned RowCount     = NumWords / NumLanes;
    localparam int unsigned RowBits      = $clog2(RowCount);

    logic [63:0] shadow [int unsigned];
    int unsigned lane_words [NumLanes][$];
    mem_slot_t   lane_plan [NumLanes][$];
    mem_step     steps [$];
    mem_step     settled [$];
    longint      claim_cycle = -1;
    bit          port_claimed [NumReq];
    bit          port_blocked [NumReq];

    function new(sau_env env);
      super.new(env);
    endfunction

    function int unsigned lane_of_word(int unsigned word);
      return word % NumLanes;
    endfunction

    // Words of a lane: one main word and one for each row bit, differing from
    // it in that bit alone. The rows are shared by all lanes, so the two
    // lanes of a bank work on the same rows.
    function void choose_words();
      int unsigned row = $urandom_range(RowCount - 1);
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_words[lane].delete();
        lane_words[lane].push_back(row * NumLanes + lane);
        for (int b = 0; b < RowBits; b++) lane_words[lane].push_back((row ^ (1 << b)) * NumLanes + lane);
      end
    endfunction

    function int unsigned other_word(int unsigned lane);
      return lane_words[lane][$urandom_range(RowBits, 1)];
    endfunction

    // ========================================================================
    // Operands
    // ========================================================================
    function logic [63:0] corner_value();
      case ($urandom_range(9))
        0:       return '0;
        1:       return '1;
        2:       return 64'h8000_0000_8000_0000;
        3:       return 64'h7fff_ffff_7fff_ffff;
        4:       return 64'h0000_0000_ffff_ffff;
        5:       return 64'h7fff_ffff_8000_0000;
        6:       return 64'h8000_0000_7fff_ffff;
        7:       return 64'($urandom_range(3));
        default: return {$urandom(), $urandom()};
      endcase
    endfunction

    // Operands near the current value: compare values that hit or miss by
    // one bit, minimum and maximum operands around the sign bit of the half
    function void pick_operands(sau_op_e op, int unsigned kind, logic [63:0] current,
                                output logic [63:0] data, output logic [63:0] cmp);
      logic [63:0] value;
      logic [63:0] filler;
      int unsigned top;

      top    = (kind == KindWord) ? 63 : 31;
      value  = (kind == KindWord) ? current : {32'd0, (kind == KindHigh) ? current[63:32] : current[31:0]};
      filler = (kind == KindWord) ? 64'd0 : {$urandom(), 32'd0};
      data   = corner_value();
      cmp    = corner_value();

      case (op)
        OP_CAS: begin
          if ($urandom_range(1) == 1) cmp = value | filler;
          else cmp = (value ^ (64'd1 << $urandom_range(top))) | filler;
        end
        OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX: begin
          case ($urandom_range(6))
            0: data = value ^ (64'd1 << top);
            1: data = value ^ (64'd1 << top) ^ 64'd1;
            2: data = value + 64'd1;
            3: data = value - 64'd1;
            4: data = value;
            5: data = value ^ 64'h8000_0000;
            default: ;
          endcase
          if (kind != KindWord) data = {$urandom(), data[31:0]};
        end
        OP_FETCH_ADD: begin
          if ($urandom_range(2) == 0) data = 64'd1;
        end
        default: ;
      endcase
    endfunction

    // ========================================================================
    // Issue and check
    // ========================================================================
    function int pick_port();
      int unsigned free [$];
      if (claim_cycle != env.cycle) begin
        foreach (port_claimed[r]) port_claimed[r] = 0;
        claim_cycle = env.cycle;
      end
      for (int r = 0; r < NumReq; r++) begin
        if (!port_claimed[r] && !port_blocked[r]) free.push_back(r);
      end
      if (free.size() == 0) return -1;
      return int'(free[$urandom_range(free.size() - 1)]);
    endfunction

    function void claim(int unsigned port);
      if (claim_cycle != env.cycle) begin
        foreach (port_claimed[r]) port_claimed[r] = 0;
        claim_cycle = env.cycle;
      end
      port_claimed[port] = 1;
    endfunction

    // Send one operation now. Its effect on the copy of the word is applied
    // at once, because the operations are accepted in the order of issue.
    task issue(int unsigned word, sau_op_e op, int unsigned kind, logic [63:0] data,
               logic [63:0] cmp, int port, bit answered, bit effect, output mem_step step,
               input bit known = 1);
      logic [63:0] new_word;
      if (port < 0) port = pick_port();
      step          = new();
      step.item     = mem(op, kind == KindWord, 12'(word), kind == KindHigh, data, cmp);
      step.port     = port;
      step.word     = word;
      step.kind     = kind;
      step.accept   = env.cycle + longint'(SendToAccept);
      step.answered = answered;
      step.known    = known;
      mem_apply(op, kind == KindWord, kind == KindHigh, shadow[word], data, cmp, new_word, step.old_value);
      if (effect) shadow[word] = new_word;
      claim(port);
      steps.push_back(step);
      env.send(port, step.item);
    endtask

    task issue_slot(mem_slot_t slot);
      logic [63:0] data;
      logic [63:0] cmp;
      mem_step     step;
      case (slot.mode)
        // The memory has no reset, so the old value of the first swap is unknown
        ModeInit: begin
          shadow[slot.word] = '0;
          issue(slot.word, OP_SWAP, KindWord, corner_value(), '0, -1, 1, 1, step, 0);
        end
        ModeRead: issue(slot.word, OP_FETCH_OR, KindWord, '0, '0, -1, 1, 1, step);
        default: begin
          pick_operands(slot.op, slot.kind, shadow[slot.word], data, cmp);
          issue(slot.word, slot.op, slot.kind, data, cmp, -1, 1, 1, step);
        end
      endcase
    endtask

    function void add_slot(int unsigned lane, int unsigned offset, int unsigned word, sau_op_e op,
                           int unsigned kind, int unsigned mode = ModeRandom);
      mem_slot_t slot;
      slot.offset = offset;
      slot.word   = word;
      slot.op     = op;
      slot.kind   = kind;
      slot.mode   = mode;
      lane_plan[lane].push_back(slot);
    endfunction

    function sau_op_e random_op();
      return sau_op_e'($urandom_range(MemOps - 1));
    endfunction

    // Issue every lane plan, each slot in the cycle its offset gives
    task run_plan();
      longint base = env.cycle;
      bit     busy = 1;
      while (busy) begin
        busy = 0;
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (lane_plan[lane].size() == 0) continue;
          busy = 1;
          if (longint'(lane_plan[lane][0].offset) == env.cycle - base) issue_slot(lane_plan[lane].pop_front());
        end
        if (busy) env.wait_cycles(1);
      end
    endtask

    task initialize();
      foreach (lane_words[lane]) begin
        foreach (lane_words[lane][i]) add_slot(lane, i, lane_words[lane][i], OP_SWAP, KindWord, ModeInit);
      end
      run_plan();
    endtask

    task read_back();
      foreach (lane_words[lane]) begin
        foreach (lane_words[lane][i]) add_slot(lane, i, lane_words[lane][i], OP_FETCH_OR, KindWord, ModeRead);
      end
      run_plan();
    endtask

    // Wait for every issued operation and check its acceptance, response
    // cycle and old value
    task settle();
      foreach (steps[i]) begin
        mem_step step = steps[i];
        string   what;
        env.wait_item(step.item);
        what = $sformatf("op 0x%02h size64 %0b word %0d half %0d accepted in %0d",
                         step.item.req.op, step.item.req.size64, step.word, step.kind == KindHigh,
                         step.accept);
        if (step.answered) begin
          check(step.item.done && !step.item.killed && step.item.rsp.status == ST_OK &&
                step.item.rsp_cycle == step.accept + 4,
                $sformatf("cycle %0d port rsp_o[%0d]: %s expected ST_OK in cycle %0d, seen status 0x%0h in %0d (killed %0b)",
                          step.item.rsp_cycle, step.port, what, step.accept + 4, step.item.rsp.status,
                          step.item.rsp_cycle, step.item.killed));
          check(!step.known || step.item.rsp.data === step.old_value,
                $sformatf("cycle %0d port rsp_o[%0d].data: %s data 0x%016h cmp 0x%016h expected old value 0x%016h seen 0x%016h",
                          step.item.rsp_cycle, step.port, what, step.item.req.data, step.item.req.cmp,
                          step.old_value, step.item.rsp.data));
        end else begin
          check(step.item.killed && step.item.hs_cycle == step.accept - 1,
                $sformatf("cycle %0d port %0d: %s expected taken in %0d and killed, seen taken in %0d, killed %0b",
                          env.cycle, step.port, what, step.accept - 1, step.item.hs_cycle, step.item.killed));
        end
        settled.push_back(step);
      end
      steps.delete();
    endtask

    function int unsigned distance_bin(longint distance);
      return (distance >= longint'(DistanceBins)) ? DistanceBins - 1 : 32'(distance - 1);
    endfunction

    // Every bin of a count must be hit
    function void expect_seen(int unsigned count, string what);
      check(count > 0, $sformatf("cycle %0d: no %s seen", env.cycle, what));
    endfunction

  endclass

  // ==========================================================================
  // mem_forward
  // ==========================================================================
  // Same-word operations at every distance, with every opcode and size pair,
  // compare-and-swap hits and misses, minimum and maximum around the sign
  // bits, long back-to-back chains, words of one lane interleaved and both
  // lanes of a bank at once. The counts are taken from the responses.
  class test_mem_forward extends mem_test;

    localparam int unsigned ChainLength = 48;
    localparam int unsigned LongChain   = 32;

    int unsigned dist_op     [DistanceBins][MemOps];
    int unsigned dist_kind   [DistanceBins][KindCount][KindCount];
    int unsigned cas_seen    [DistanceBins][KindCount][2];
    int unsigned sign_seen   [3][CompareOps][KindCount][2];
    int unsigned interleaved [DistanceBins];
    int unsigned row_bit_seen [RowBits];
    int unsigned bank_pairs;
    int unsigned long_chains;

    function new(sau_env env);
      super.new(env);
    endfunction

    // Pairs of every distance, size pair and later opcode, spread over the lanes
    task sweep();
      int unsigned cases [$];
      int unsigned offset [NumLanes];
      int unsigned lane;
      for (int c = 0; c < DistanceBins * KindCount * KindCount * MemOps; c++) cases.push_back(c);
      cases.shuffle();
      foreach (cases[i]) begin
        int unsigned code     = cases[i];
        sau_op_e     op       = sau_op_e'(code % MemOps);
        int unsigned kind     = (code / MemOps) % KindCount;
        int unsigned previous = (code / (MemOps * KindCount)) % KindCount;
        int unsigned distance = code / (MemOps * KindCount * KindCount) + 1;
        int unsigned word;
        lane = i % NumLanes;
        word = lane_words[lane][0];
        add_slot(lane, offset[lane], word, random_op(), previous);
        add_slot(lane, offset[lane] + distance, word, op, kind);
        offset[lane] += distance + 1 + $urandom_range(2);
      end
      run_plan();
    endtask

    // Back-to-back operations on one word of every lane
    task chains();
      for (int lane = 0; lane < NumLanes; lane++) begin
        for (int i = 0; i < ChainLength; i++) begin
          add_slot(lane, i, lane_words[lane][0], random_op(), $urandom_range(KindCount - 1));
        end
      end
      run_plan();
    endtask

    // Random operations on the words of every lane
    task random_traffic(int unsigned cycles);
      for (int lane = 0; lane < NumLanes; lane++) begin
        for (int t = 0; t < cycles; t++) begin
          if ($urandom_range(99) < 35) continue;
          add_slot(lane, t, $urandom_range(1) == 1 ? lane_words[lane][0] : other_word(lane), random_op(),
                   $urandom_range(KindCount - 1));
        end
      end
      run_plan();
    endtask

    // Counts from the acceptance cycles of the answered operations
    function void tally();
      longint      word_accept [int unsigned];
      int unsigned word_kind [int unsigned];
      int unsigned word_run [int unsigned];
      longint      lane_accept [NumLanes];
      int unsigned lane_word [NumLanes];
      longint      pair_cycle [NumLanes];

      foreach (lane_accept[lane]) begin
        lane_accept[lane] = -1;
        pair_cycle[lane]  = -1;
      end

      foreach (settled[i]) begin
        mem_step     step = settled[i];
        sau_op_e     op   = sau_op_e'(step.item.req.op);
        int unsigned lane = lane_of_word(step.word);
        longint      accept;
        longint      distance;
        int unsigned bin;
        logic [63:0] old;
        logic [63:0] data;
        logic [63:0] cmp;
        int unsigned top;

        if (!step.answered || !step.item.done || step.item.killed) continue;
        accept = step.item.rsp_cycle - 4;
        old    = step.item.rsp.data;
        top    = (step.kind == KindWord) ? 63 : 31;
        data   = (step.kind == KindWord) ? step.item.req.data : {32'd0, step.item.req.data[31:0]};
        cmp    = (step.kind == KindWord) ? step.item.req.cmp : {32'd0, step.item.req.cmp[31:0]};

        if (word_accept.exists(step.word)) begin
          distance = accept - word_accept[step.word];
          bin      = distance_bin(distance);
          dist_op[bin][int'(op)]++;
          dist_kind[bin][word_kind[step.word]][step.kind]++;
          if (op == OP_CAS) cas_seen[bin][step.kind][old === cmp]++;
          if (distance <= 3 && op inside {OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX}) begin
            sign_seen[distance - 1][int'(op) - int'(OP_SMIN)][step.kind][old[top] != data[top]]++;
          end
          if (distance >= 2 && lane_accept[lane] == accept - 1 && lane_word[lane] != step.word) begin
            int unsigned rows = (lane_word[lane] ^ step.word) / NumLanes;
            interleaved[bin]++;
            for (int b = 0; b < RowBits; b++) if (rows == (1 << b)) row_bit_seen[b]++;
          end
          word_run[step.word] = (distance == 1) ? word_run[step.word] + 1 : 1;
          if (word_run[step.word] == LongChain) long_chains++;

          // Both lanes of a bank forwarding from the execute stage in one cycle
          if (distance == 1) begin
            if (pair_cycle[lane ^ (NumLanes / 2)] == accept) bank_pairs++;
            pair_cycle[lane] = accept;
          end
        end else begin
          word_run[step.word] = 1;
        end
        word_accept[step.word] = accept;
        word_kind[step.word]   = step.kind;
        lane_accept[lane]      = accept;
        lane_word[lane]        = step.word;
      end
    endfunction

    function void check_counts();
      string names [3] = '{"64-bit", "low half", "high half"};
      int unsigned pairs = 0;
      for (int d = 0; d < DistanceBins; d++) begin
        string distance = $sformatf("distance %0d%s", d + 1, d == DistanceBins - 1 ? " or more" : "");
        for (int op = 0; op < MemOps; op++) begin
          expect_seen(dist_op[d][op], $sformatf("op 0x%02h at %s", op, distance));
          pairs += dist_op[d][op];
        end
        for (int p = 0; p < KindCount; p++) begin
          for (int k = 0; k < KindCount; k++) begin
            expect_seen(dist_kind[d][p][k], $sformatf("%s after %s at %s", names[k], names[p], distance));
          end
        end
        for (int k = 0; k < KindCount; k++) begin
          expect_seen(cas_seen[d][k][1], $sformatf("%s compare-and-swap hit at %s", names[k], distance));
          expect_seen(cas_seen[d][k][0], $sformatf("%s compare-and-swap miss at %s", names[k], distance));
        end
        if (d >= 1 && d <= 3) expect_seen(interleaved[d], $sformatf("other word of the lane between a pair at %s", distance));
      end
      for (int d = 0; d < 3; d++) begin
        for (int op = 0; op < CompareOps; op++) begin
          for (int k = 0; k < KindCount; k++) begin
            expect_seen(sign_seen[d][op][k][1], $sformatf("op 0x%02h %s with sign bits differing at distance %0d",
                                                      int'(OP_SMIN) + op, names[k], d + 1));
            expect_seen(sign_seen[d][op][k][0], $sformatf("op 0x%02h %s with sign bits equal at distance %0d",
                                                      int'(OP_SMIN) + op, names[k], d + 1));
          end
        end
      end
      for (int b = 0; b < RowBits; b++) begin
        expect_seen(row_bit_seen[b], $sformatf("word differing in row bit %0d accepted in the cycle before", b));
      end
      expect_seen(bank_pairs, "pair of lanes of one bank both at distance 1 in one cycle");
      expect_seen(long_chains, $sformatf("chain of %0d back-to-back operations on one word", LongChain));
      $display("mem_forward: %0d same-word pairs, %0d interleaved, %0d bank pairs, %0d long chains",
               pairs, interleaved[1] + interleaved[2] + interleaved[3], bank_pairs, long_chains);
      for (int d = 0; d < DistanceBins; d++) begin
        string line = $sformatf("mem_forward: distance %0d%s by op:", d + 1, d == DistanceBins - 1 ? "+" : "");
        for (int op = 0; op < MemOps; op++) line = {line, $sformatf(" %0d", dist_op[d][op])};
        $display("%s", line);
      end
    endfunction

    task body();
      int unsigned cycles = 2000;
      void'($value$plusargs("CYCLES=%d", cycles));
      choose_words();
      initialize();
      sweep();
      chains();
      random_traffic(cycles);
      read_back();
      settle();
      tally();
      check_counts();
    endtask

  endclass

  // ==========================================================================
  // mem_kill
  // ==========================================================================
  // Operations killed by their requester's reset in each stage, with other
  // requesters' operations on the same word around them, and block resets
  // in the middle of back-to-back chains.
  class test_mem_kill extends mem_test;

    localparam int unsigned Stages     = 4;
    localparam int unsigned Olders     = 4;
    localparam int unsigned Followers  = 3;
    localparam int unsigned ResetRounds = 8;
    localparam int unsigned KillAt     = 4;

    int unsigned kill_seen   [Stages][Olders][Followers];
    int unsigned kill_rounds;
    int unsigned reset_age   [6];
    int unsigned after_reset;

    function new(sau_env env);
      super.new(env);
    endfunction

    // The killed operation K is accepted in a and its requester is in reset
    // from a + stage. The previous operation on the word, from another
    // requester, lies at the distance older before it (4 stands for none
    // in flight), and other requesters follow it on the same word, in every
    // one of the next three cycles unless sparse. With extra set, the
    // requester has more operations behind K, killed in earlier stages.
    task kill_round(int unsigned stage, int unsigned older, bit extra, bit sparse);
      int unsigned lane   = $urandom_range(NumLanes - 1);
      int unsigned word   = lane_words[lane][0];
      int unsigned other  = other_word(lane);
      int          victim = $urandom_range(NumReq - 1);
      int unsigned start  = 4;
      bit          own [16];
      mem_step     step;
      mem_step     follow [$];
      mem_step     first;

      foreach (port_blocked[r]) port_blocked[r] = 0;
      port_blocked[victim] = 1;
      foreach (own[i]) own[i] = 0;
      for (int j = 1; j < stage; j++) own[start + j] = extra && $urandom_range(1) == 1;

      for (int offset = 0; offset <= start + 8; offset++) begin
        logic [63:0] data;
        logic [63:0] cmp;
        sau_op_e     op = random_op();
        int unsigned kind = $urandom_range(KindCount - 1);

        if (older <= 3 && offset == start - older) begin
          pick_operands(op, kind, shadow[word], data, cmp);
          issue(word, op, kind, data, cmp, -1, 1, 1, step);
        end else if (offset == start || own[offset]) begin
          pick_operands(op, kind, shadow[word], data, cmp);
          issue(word, op, kind, data, cmp, victim, 0, stage - (offset - start) == KillAt, step);
          if (offset == start) first = step;
        end else if (offset > start && (offset <= start + 3 && !sparse || $urandom_range(3) != 0)) begin
          int unsigned target = (offset > start + 3 || sparse) && $urandom_range(3) == 0 ? other : word;
          pick_operands(op, kind, shadow[target], data, cmp);
          issue(target, op, kind, data, cmp, -1, 1, 1, step);
          if (target == word) follow.push_back(step);
        end

        // In reset from cycle n + 3 when called after cycle n, so from
        // a + stage for the operation sent in cycle start
        if (offset == start + stage) begin
          env.resets.requester_reset(NumReq'(1) << victim, $urandom_range(3, 1));
        end
        env.wait_cycles(1);
      end

      settle();
      kill_rounds++;
      foreach (follow[i]) begin
        longint distance = follow[i].item.rsp_cycle - 4 - first.accept;
        if (follow[i].item.done && !follow[i].item.killed && distance >= 1 && distance <= 3) begin
          kill_seen[stage - 1][older - 1][int'(distance) - 1]++;
        end
      end
      env.wait_cycles(10);
      port_blocked[victim] = 0;
    endtask

    // A chain of back-to-back operations on one lane and, at random, on the
    // other lane of its bank, cut by a block reset. Operations answered
    // before the reset keep their writes; later ones are lost. Requests
    // presented during the reset go to the same words and are accepted from
    // R + 2 on, one per cycle in requester order.
    task reset_round();
      int unsigned lane   = $urandom_range(NumLanes - 1);
      int unsigned pair   = lane ^ (NumLanes / 2);
      int unsigned length = $urandom_range(4, 1);
      int unsigned cut    = 8 + $urandom_range(4);
      longint      reset_cycle;
      longint      release_cycle;
      int unsigned ports [$];
      mem_step     step;
      mem_step     chain [$];

      foreach (port_blocked[r]) port_blocked[r] = 0;
      for (int offset = 0; offset < cut; offset++) begin
        logic [63:0] data;
        logic [63:0] cmp;
        sau_op_e     op;
        int unsigned kind;
        int unsigned word;
        // Accepted in offset + 3, reset asserted in cut + 2
        bit          kept = offset + int'(SendToAccept) + 4 < int'(cut) + 2;

        op   = random_op();
        kind = $urandom_range(KindCount - 1);
        word = $urandom_range(3) == 0 ? other_word(lane) : lane_words[lane][0];
        pick_operands(op, kind, shadow[word], data, cmp);
        issue(word, op, kind, data, cmp, -1, kept, kept, step);
        if (word == lane_words[lane][0]) chain.push_back(step);
        if ($urandom_range(1) == 1) begin
          op   = random_op();
          kind = $urandom_range(KindCount - 1);
          word = lane_words[pair][0];
          pick_operands(op, kind, shadow[word], data, cmp);
          issue(word, op, kind, data, cmp, -1, kept, kept, step);
        end
        env.wait_cycles(1);
      end

      env.resets.block_reset(length);
      reset_cycle   = env.cycle + 2;
      release_cycle = reset_cycle + longint'(length);
      foreach (chain[i]) begin
        longint age = reset_cycle - chain[i].accept;
        if (age >= 0 && age <= 5) reset_age[int'(age)]++;
      end
      env.wait_cycles(2);

      // Presented in R, taken in R + 1, queued heads accepted in port order
      for (int r = 0; r < NumReq; r++) ports.push_back(r);
      ports.shuffle();
      ports = ports[0:5];
      ports.sort();
      begin
        int unsigned rank [2] = '{0, 0};
        foreach (ports[i]) begin
          logic [63:0] data;
          logic [63:0] cmp;
          sau_op_e     op   = random_op();
          int unsigned kind = $urandom_range(KindCount - 1);
          int unsigned side = (i % 3 == 2) ? 1 : 0;
          int unsigned word = lane_words[(side == 1) ? pair : lane][0];
          pick_operands(op, kind, shadow[word], data, cmp);
          issue(word, op, kind, data, cmp, ports[i], 1, 1, step);
          step.accept = release_cycle + 2 + longint'(rank[side]);
          rank[side]++;
          if (side == 0) after_reset++;
        end
      end

      settle();
      check(env.resets.release_cycle == release_cycle,
            $sformatf("cycle %0d: block reset expected to end with R = %0d, seen R = %0d",
                      env.cycle, release_cycle, env.resets.release_cycle));
      env.wait_cycles(5);
    endtask

    function void check_counts();
      for (int s = 0; s < Stages; s++) begin
        for (int o = 0; o < Olders; o++) begin
          for (int f = 0; f < Followers; f++) begin
            expect_seen(kill_seen[s][o][f],
                        $sformatf("operation killed in a + %0d, previous one on the word at distance %0d%s, next at distance %0d",
                                  s + 1, o + 1, o == Olders - 1 ? " or more" : "", f + 1));
          end
        end
      end
      for (int age = 1; age <= 5; age++) begin
        expect_seen(reset_age[age], $sformatf("chain operation accepted %0d cycles before a block reset", age));
      end
      expect_seen(after_reset, "same-word chain accepted from R + 2");
      $display("mem_kill: %0d kill rounds, %0d reset rounds, %0d operations right after a reset",
               kill_rounds, ResetRounds, after_reset);
    endfunction

    task body();
      choose_words();
      initialize();
      settle();
      for (int sparse = 0; sparse < 2; sparse++) begin
        for (int older = 1; older <= Olders; older++) begin
          for (int stage = 1; stage <= Stages; stage++) begin
            kill_round(stage, older, 0, sparse == 1);
            kill_round(stage, older, 1, sparse == 1);
          end
        end
      end
      for (int round = 0; round < ResetRounds; round++) reset_round();
      read_back();
      settle();
      check_counts();
    endtask

  endclass
