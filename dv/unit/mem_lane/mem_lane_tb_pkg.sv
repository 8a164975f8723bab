// ============================================================================
// mem_lane_tb_pkg.sv
// Reference model, stimulus and checks for memory lanes
// ============================================================================
package mem_lane_tb_pkg;

  import sau_pkg::*;

  localparam int unsigned MemOpCount   = 10;
  localparam int unsigned DistanceBins = 4;
  localparam int unsigned KillStages   = 3;
  localparam int unsigned ResultCycle  = 3;

  // ==========================================================================
  // Reference memory
  // ==========================================================================
  // Words of one lane, changed one operation at a time in acceptance order
  class lane_reference;

    bit [63:0] words[int unsigned];

    function bit [63:0] peek(int unsigned row);
      return words.exists(row) ? words[row] : 64'd0;
    endfunction

    // Applies one operation and returns the value that the lane must answer
    function bit [63:0] apply(sau_lane_op_t op, output bit cas_stored);
      bit [63:0] word;
      bit [63:0] old;
      bit [63:0] operand;
      bit [63:0] compare;
      bit [63:0] result;
      bit        less_signed;
      bit        less_unsigned;

      word = peek(int'(op.row));
      if (op.size64) begin
        old           = word;
        operand       = op.data;
        compare       = op.cmp;
        less_signed   = $signed(old) < $signed(operand);
        less_unsigned = old < operand;
      end else begin
        old           = op.upper ? {32'd0, word[63:32]} : {32'd0, word[31:0]};
        operand       = {32'd0, op.data[31:0]};
        compare       = {32'd0, op.cmp[31:0]};
        less_signed   = $signed(old[31:0]) < $signed(operand[31:0]);
        less_unsigned = old[31:0] < operand[31:0];
      end

      cas_stored = 1'b0;
      case (op.op)
        OP_FETCH_ADD: result = old + operand;
        OP_FETCH_AND: result = old & operand;
        OP_FETCH_OR:  result = old | operand;
        OP_FETCH_XOR: result = old ^ operand;
        OP_SWAP:      result = operand;
        OP_CAS: begin
          cas_stored = (old == compare);
          result     = cas_stored ? operand : old;
        end
        OP_SMIN:      result = less_signed ? old : operand;
        OP_SMAX:      result = less_signed ? operand : old;
        OP_UMIN:      result = less_unsigned ? old : operand;
        OP_UMAX:      result = less_unsigned ? operand : old;
        default:      result = old;
      endcase

      if (op.size64) begin
        word = result;
      end else if (op.upper) begin
        word[63:32] = result[31:0];
      end else begin
        word[31:0] = result[31:0];
      end
      words[int'(op.row)] = word;
      return old;
    endfunction

  endclass

  // ==========================================================================
  // Requester resets
  // ==========================================================================
  // Each requester enters reset at random for one to four cycles
  class reset_stimulus;

    int unsigned num_req;
    int unsigned remaining[];
    int unsigned rate_per_mille;

    function new(int unsigned num_req);
      this.num_req   = num_req;
      remaining      = new[num_req];
      rate_per_mille = 0;
    endfunction

    function bit [31:0] step();
      bit [31:0] in_reset;
      in_reset = '0;
      for (int unsigned id = 0; id < num_req; id++) begin
        if (remaining[id] == 0 && $urandom_range(999, 0) < rate_per_mille) begin
          remaining[id] = $urandom_range(4, 1);
        end
        if (remaining[id] != 0) begin
          in_reset[id]  = 1'b1;
          remaining[id] = remaining[id] - 1;
        end
      end
      return in_reset;
    endfunction

  endclass

  // ==========================================================================
  // Lane agent
  // ==========================================================================
  typedef struct {
    sau_lane_op_t op;
    int unsigned  accept;
    int unsigned  kill_stage;
    bit           old_unknown;
  } pending_t;

  class lane_agent;

    string         name;
    int unsigned   num_req;
    int unsigned   rows[$];
    int unsigned   hot_rows;
    int unsigned   issue_percent;
    lane_reference reference;
    pending_t      pending[$];

    int unsigned   passed;
    int unsigned   failed;

    // Coverage
    int unsigned   op_count[MemOpCount][2];
    int unsigned   half_count[2];
    int unsigned   distance_count[DistanceBins];
    int unsigned   kill_count[KillStages];
    int unsigned   killed_neighbour_count;
    int unsigned   cas_stored_count;
    int unsigned   cas_kept_count;

    // Same-row history, by acceptance cycle
    int unsigned   last_live[int unsigned];
    int unsigned   last_any[int unsigned];
    int unsigned   last_any_kill[int unsigned];

    function new(string name, int unsigned num_req, int unsigned rows[$], int unsigned hot_rows);
      this.name     = name;
      this.num_req  = num_req;
      this.rows     = rows;
      this.hot_rows = hot_rows;
      issue_percent = 100;
      reference     = new();
    endfunction

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------
    function bit [63:0] pick_value();
      case ($urandom_range(9, 0))
        0:       return 64'd0;
        1:       return 64'd1;
        2:       return '1;
        3:       return 64'h8000_0000_0000_0000;
        4:       return 64'h7fff_ffff_ffff_ffff;
        5:       return {$urandom(), 32'h8000_0000};
        6:       return {$urandom(), 32'h7fff_ffff};
        7:       return {$urandom(), 32'hffff_ffff};
        default: return {$urandom(), $urandom()};
      endcase
    endfunction

    function int unsigned pick_row();
      if (hot_rows != 0 && $urandom_range(99, 0) < 50) begin
        return rows[$urandom_range(hot_rows - 1, 0)];
      end
      return rows[$urandom_range(rows.size() - 1, 0)];
    endfunction

    // Requester that is neither in reset nor accepted by another lane in this
    // cycle, as the ingress would pick
    function bit pick_requester(bit [31:0] blocked, output bit [ReqIdW-1:0] req_id);
      int unsigned first;
      first = $urandom_range(num_req - 1, 0);
      for (int unsigned offset = 0; offset < num_req; offset++) begin
        req_id = ReqIdW'((first + offset) % num_req);
        if (!blocked[req_id]) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function sau_lane_op_t idle();
      sau_lane_op_t op;
      op      = '0;
      op.data = {$urandom(), $urandom()};
      op.cmp  = {$urandom(), $urandom()};
      op.row  = RowW'($urandom());
      return op;
    endfunction

    function void push(sau_lane_op_t op, int unsigned cycle, bit old_unknown);
      pending_t entry;
      entry.op          = op;
      entry.accept      = cycle;
      entry.kill_stage  = 0;
      entry.old_unknown = old_unknown;
      pending.push_back(entry);
    endfunction

    // Random operation, issued with probability issue_percent
    function sau_lane_op_t random_op(int unsigned cycle, bit [31:0] blocked);
      sau_lane_op_t op;
      bit [63:0]    current;

      op = idle();
      if ($urandom_range(99, 0) >= issue_percent || !pick_requester(blocked, op.req_id)) begin
        return op;
      end

      op.valid  = 1'b1;
      op.op     = sau_op_e'($urandom_range(MemOpCount - 1, 0));
      op.size64 = 1'($urandom_range(1, 0));
      op.upper  = op.size64 ? 1'b0 : 1'($urandom_range(1, 0));
      op.row    = RowW'(pick_row());
      op.data   = pick_value();
      op.cmp    = pick_value();

      // Compare with the word as executed so far, so that some
      // compare-and-swaps store
      current = reference.peek(int'(op.row));
      if (op.op == OP_CAS && $urandom_range(1, 0) == 1) begin
        if (op.size64) begin
          op.cmp = current;
        end else begin
          op.cmp[31:0] = op.upper ? current[63:32] : current[31:0];
        end
      end

      push(op, cycle, 1'b0);
      return op;
    endfunction

    // 64-bit swap that gives a row a known value
    function sau_lane_op_t init_op(int unsigned cycle, int unsigned index, bit [31:0] blocked);
      sau_lane_op_t op;
      op = idle();
      if (!pick_requester(blocked, op.req_id)) begin
        return op;
      end
      op.valid  = 1'b1;
      op.op     = OP_SWAP;
      op.size64 = 1'b1;
      op.upper  = 1'b0;
      op.row    = RowW'(rows[index]);
      op.data   = {$urandom(), $urandom()};
      push(op, cycle, 1'b1);
      return op;
    endfunction

    // 64-bit fetch-or of zero that reads a row back
    function sau_lane_op_t read_op(int unsigned cycle, int unsigned index, bit [31:0] blocked);
      sau_lane_op_t op;
      op = idle();
      if (!pick_requester(blocked, op.req_id)) begin
        return op;
      end
      op.valid  = 1'b1;
      op.op     = OP_FETCH_OR;
      op.size64 = 1'b1;
      op.upper  = 1'b0;
      op.row    = RowW'(rows[index]);
      op.data   = '0;
      push(op, cycle, 1'b0);
      return op;
    endfunction

    // ------------------------------------------------------------------------
    // Checks
    // ------------------------------------------------------------------------
    function void fail(string message);
      failed++;
      $error("%s: %s", name, message);
    endfunction

    function void note_history(pending_t entry);
      int unsigned row;
      row                = int'(entry.op.row);
      last_any[row]      = entry.accept;
      last_any_kill[row] = entry.kill_stage;
      if (entry.kill_stage == 0) begin
        last_live[row] = entry.accept;
      end
    endfunction

    function void cover_live(pending_t entry);
      int unsigned row;
      int unsigned distance;
      row = int'(entry.op.row);
      if (last_live.exists(row)) begin
        distance = entry.accept - last_live[row];
        distance_count[(distance > DistanceBins) ? DistanceBins - 1 : distance - 1]++;
      end
      // Nearest older operation on the row was killed in its execute cycle
      if (last_any.exists(row) && entry.accept - last_any[row] <= 2 &&
          last_any_kill[row] == KillStages) begin
        killed_neighbour_count++;
      end
      op_count[int'(entry.op.op)][entry.op.size64]++;
      if (!entry.op.size64) begin
        half_count[entry.op.upper]++;
      end
    endfunction

    // Called once a cycle with the inputs and the output of that cycle
    function void observe(int unsigned cycle, bit [31:0] in_reset, sau_result_t res);
      pending_t    entry;
      bit [63:0]   expected;
      bit          cas_stored;
      int unsigned age;

      // Kills of this cycle
      foreach (pending[index]) begin
        age = cycle - pending[index].accept;
        if (age >= 1 && age <= ResultCycle && pending[index].kill_stage == 0 &&
            in_reset[pending[index].op.req_id]) begin
          pending[index].kill_stage = age;
        end
      end

      if (pending.size() == 0 || pending[0].accept + ResultCycle != cycle) begin
        if (res.valid !== 1'b0) begin
          fail($sformatf("cycle %0d: result with no operation due", cycle));
        end
        return;
      end

      entry = pending.pop_front();

      if (entry.kill_stage != 0) begin
        kill_count[entry.kill_stage-1]++;
        note_history(entry);
        if (res.valid !== 1'b0) begin
          fail($sformatf("cycle %0d: killed operation of requester %0d answered",
                         cycle, entry.op.req_id));
        end else begin
          passed++;
        end
        return;
      end

      cover_live(entry);
      note_history(entry);
      expected = reference.apply(entry.op, cas_stored);
      if (entry.op.op == OP_CAS) begin
        if (cas_stored) begin
          cas_stored_count++;
        end else begin
          cas_kept_count++;
        end
      end

      if (res.valid !== 1'b1) begin
        fail($sformatf("cycle %0d: no result for %s of requester %0d row %0d",
                       cycle, entry.op.op.name(), entry.op.req_id, entry.op.row));
      end else if (res.req_id !== entry.op.req_id || res.rsp.status !== ST_OK) begin
        fail($sformatf("cycle %0d: result requester %0d status %0h, expected %0d and OK",
                       cycle, res.req_id, res.rsp.status, entry.op.req_id));
      end else if (!entry.old_unknown && res.rsp.data !== expected) begin
        fail({$sformatf("cycle %0d: %s size64 %0b upper %0b row %0d data %h cmp %h",
                        cycle, entry.op.op.name(), entry.op.size64, entry.op.upper,
                        entry.op.row, entry.op.data, entry.op.cmp),
              $sformatf(" returned %h, expected %h", res.rsp.data, expected)});
      end else begin
        passed++;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Coverage goals
    // ------------------------------------------------------------------------
    function void require(bit condition, string what);
      if (condition) begin
        passed++;
      end else begin
        fail($sformatf("coverage not reached: %s", what));
      end
    endfunction

    function void report();
      sau_op_e opcode;
      for (int unsigned code = 0; code < MemOpCount; code++) begin
        opcode = sau_op_e'(code);
        for (int unsigned size64 = 0; size64 < 2; size64++) begin
          require(op_count[code][size64] != 0, $sformatf("%s size64 %0d", opcode.name(), size64));
        end
      end
      for (int unsigned bin = 0; bin < DistanceBins; bin++) begin
        require(distance_count[bin] != 0, $sformatf("same-row distance bin %0d", bin + 1));
      end
      for (int unsigned stage = 0; stage < KillStages; stage++) begin
        require(kill_count[stage] != 0, $sformatf("kill in cycle a+%0d", stage + 1));
      end
      require(killed_neighbour_count != 0, "live operation behind one killed in execute");
      require(half_count[0] != 0 && half_count[1] != 0, "both 32-bit halves");
      require(cas_stored_count != 0 && cas_kept_count != 0, "compare-and-swap stored and kept");

      $display("%s: same-row distance 1/2/3/4+ %0d/%0d/%0d/%0d", name,
               distance_count[0], distance_count[1], distance_count[2], distance_count[3]);
      $display("%s: kills a+1/a+2/a+3 %0d/%0d/%0d, behind a kill in execute %0d", name,
               kill_count[0], kill_count[1], kill_count[2], killed_neighbour_count);
      $display("%s: compare-and-swap stored %0d, kept %0d", name, cas_stored_count,
               cas_kept_count);
    endfunction

  endclass

endpackage
