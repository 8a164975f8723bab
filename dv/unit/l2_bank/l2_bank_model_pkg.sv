// ============================================================================
// l2_bank_model_pkg.sv
// Transaction-level reference model of one L2 bank
// ============================================================================
package l2_bank_model_pkg;

  import sau_l2_pkg::*;

  localparam int unsigned MaxPorts  = 20;
  localparam int unsigned MaxTags   = 16;
  localparam int unsigned HitCycles = 5;

  typedef bit [LineAddrW-1:0] line_t;
  typedef bit [LineW-1:0] line_data_t;

  // ==========================================================================
  // Bank shape
  // ==========================================================================
  class bank_shape;
    string name;
    int    num_ports;
    int    num_cores;
    int    sets;
    int    ways;
    int    trackers;
    int    park_entries;
    int    wb_buffers;
    int    tag_bits;
    int    queue_depth;
    int    bank_bits;
    int    set_bits;

    function new(string name, sau_l2_cfg_t cfg);
      this.name    = name;
      num_ports    = cfg.num_ports;
      num_cores    = cfg.num_cores;
      sets         = cfg.sets_per_bank;
      ways         = cfg.ways;
      trackers     = cfg.trackers;
      park_entries = cfg.park_entries;
      wb_buffers   = cfg.wb_buffers;
      tag_bits     = cfg.tag_bits;
      queue_depth  = cfg.port_queue_depth;
      bank_bits    = l2_bank_bits(cfg.num_banks);
      set_bits     = l2_set_bits(cfg.sets_per_bank);
    endfunction

    // Bank 0 only, so the bank field stays zero
    function line_t line_of(int set, int tag);
      line_t line;
      line = line_t'(tag) << (bank_bits + set_bits);
      line |= line_t'(set) << bank_bits;
      return line;
    endfunction

    function int set_of(line_t line);
      return int'((line >> bank_bits) & line_t'(sets - 1));
    endfunction

    function bit pair_of(line_t line);
      return set_of(line) % 2 == 1;
    endfunction

    function bit is_core(int port);
      return port < num_cores;
    endfunction
  endclass

  // ==========================================================================
  // One request through the bank
  // ==========================================================================
  class bank_item;
    int           id;
    sau_l2_breq_t req;
    line_t        line;
    int           accept_cycle;
    int           answer_cycle;
    sau_l2_status_e answer_status;
    bit [LineW-1:0] answer_data;
    bit           must_bus_err;
    bit           may_bus_err;

    function new(int id, sau_l2_breq_t req);
      this.id       = id;
      this.req      = req;
      line          = line_t'(req.addr >> LineOffW);
      accept_cycle  = -1;
      answer_cycle  = -1;
      must_bus_err  = 0;
      may_bus_err   = 0;
    endfunction

    function bit is_ok();
      return req.status == L2_ST_OK;
    endfunction

    function string describe();
      return $sformatf("port %0d tag %0d %s line %h addr %h", req.port, req.tag, req.op.name(),
                       line, req.addr);
    endfunction
  endclass

  // ==========================================================================
  // Operations, written from their definitions
  // ==========================================================================
  function automatic bit [63:0] atomic_result(bit [4:0] op, bit size64, bit [63:0] old,
                                              bit [63:0] operand, bit [63:0] compare);
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] c;
    bit [63:0] r;
    bit        signed_less;

    a = size64 ? old : {32'h0, old[31:0]};
    b = size64 ? operand : {32'h0, operand[31:0]};
    c = size64 ? compare : {32'h0, compare[31:0]};
    signed_less = size64 ? ($signed(a) < $signed(b)) : ($signed(a[31:0]) < $signed(b[31:0]));
    case (op)
      5'h00:   r = a + b;
      5'h01:   r = a & b;
      5'h02:   r = a | b;
      5'h03:   r = a ^ b;
      5'h04:   r = b;
      5'h05:   r = (a == c) ? b : a;
      5'h06:   r = signed_less ? a : b;
      5'h07:   r = signed_less ? b : a;
      5'h08:   r = (a < b) ? a : b;
      5'h09:   r = (a < b) ? b : a;
      default: r = a;
    endcase
    return size64 ? r : {32'h0, r[31:0]};
  endfunction

  function automatic sau_l2_kind_e kind_of(bit [4:0] op);
    if (l2_is_atomic(op)) return L2_RSP_ATOMIC;
    if ((op == 5'(L2_READ)) || (op == 5'(L2_READ_LINE))) return L2_RSP_DATA;
    return L2_RSP_ACK;
  endfunction

  // ==========================================================================
  // Reference model and scoreboard
  // ==========================================================================
  class bank_model;
    bank_shape      shape;
    string          prefix;
    int             passed;
    int             failed;
    int             shown;

    // Line state
    line_data_t     memory        [line_t];
    line_data_t     value         [line_t];
    bit             must_writeback[line_t];
    bit             may_writeback [line_t];
    bit             lost          [line_t];
    int unsigned    sharers       [line_t];
    int             sharer_since  [bit [LineAddrW+4:0]];
    int             inv_out       [line_t];
    int             fill_out      [line_t];
    int             wb_out        [line_t];
    int             wb_answered   [line_t];
    int             filled        [int][line_t];
    int             reset_cycle   [MaxPorts];
    int             bus_error_until[line_t];

    // Requests
    bank_item       inflight      [int];
    bank_item       admission_order[$];
    int             next_id;
    int             answered;

    // Counts for the bank's events
    int             fills_seen;
    int             writebacks_seen;
    int             grants_seen;
    int             atomics_done;
    int             bus_errors_seen;
    bit             port_reset_seen;

    function new(bank_shape shape, string prefix);
      this.shape  = shape;
      this.prefix = prefix;
      passed      = 0;
      failed      = 0;
      shown       = 0;
      next_id     = 0;
    endfunction

    function void check(bit ok, int cycle, string msg);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (shown < 40) begin
          $display("MISMATCH %scycle %0d: %s", prefix, cycle, msg);
          shown++;
        end
      end
    endfunction

    // Block reset: every line invalid, dirty data lost, memory kept
    function void block_reset();
      value = memory;
      must_writeback.delete();
      may_writeback.delete();
      lost.delete();
      sharers.delete();
      sharer_since.delete();
      inv_out.delete();
      fill_out.delete();
      wb_out.delete();
      wb_answered.delete();
      filled.delete();
      bus_error_until.delete();
      inflight.delete();
      admission_order.delete();
      foreach (reset_cycle[p]) reset_cycle[p] = -1;
      answered        = 0;
      fills_seen      = 0;
      writebacks_seen = 0;
      grants_seen     = 0;
      atomics_done    = 0;
      bus_errors_seen = 0;
      port_reset_seen = 0;
    endfunction

    function line_data_t memory_line(line_t line);
      if (!memory.exists(line)) begin
        line_data_t data;
        for (int i = 0; i < LineW / 32; i++) data[i*32+:32] = $urandom();
        memory[line] = data;
      end
      return memory[line];
    endfunction

    function line_data_t line_value(line_t line);
      if (!value.exists(line)) value[line] = memory_line(line);
      return value[line];
    endfunction

    function int unsigned sharer_mask(line_t line);
      return sharers.exists(line) ? sharers[line] : 0;
    endfunction

    function int inv_count(line_t line);
      return inv_out.exists(line) ? inv_out[line] : 0;
    endfunction

    function int fill_count(line_t line);
      return fill_out.exists(line) ? fill_out[line] : 0;
    endfunction

    function int wb_count(line_t line);
      return wb_out.exists(line) ? wb_out[line] : 0;
    endfunction

    // ========================================================================
    // Ingress side
    // ========================================================================
    function int key(int port, int tag);
      return port * MaxTags + tag;
    endfunction

    function void accept(bank_item item, int cycle);
      int k;
      k = key(item.req.port, item.req.tag);
      check(!inflight.exists(k), cycle, {"tag reused while in flight: ", item.describe()});
      item.accept_cycle = cycle;
      inflight[k]       = item;
      if (item.is_ok()) admission_order.push_back(item);
      // Requests admitted shortly after a failed fill may still meet its marks
      if (bus_error_until.exists(item.line) && cycle <= bus_error_until[item.line]) begin
        item.may_bus_err = 1;
      end
      void'(line_value(item.line));
    endfunction

    function void port_reset(int port, int cycle);
      reset_cycle[port] = cycle;
      port_reset_seen   = 1;
    endfunction

    // ========================================================================
    // Responses
    // ========================================================================
    function void respond(sau_l2_bout_t bout, sau_l2_done_t done, int cycle);
      int             k;
      bank_item       item;
      bit [LineW-1:0] expected;
      sau_l2_status_e status;

      check(done.valid, cycle, "response without an end on done_o");
      k = key(bout.port, bout.tag);
      if (!inflight.exists(k)) begin
        check(0, cycle, $sformatf("response to port %0d tag %0d, which has no request in flight",
                                  bout.port, bout.tag));
        return;
      end
      item = inflight[k];
      inflight.delete(k);
      answered++;
      item.answer_cycle  = cycle;
      item.answer_status = bout.status;
      item.answer_data   = bout.data;

      // End of the request for the drain counts
      check(done.port == item.req.port && done.store == l2_is_store(item.req.op) &&
            done.drain_epoch == item.req.drain_epoch && done.reset_epoch == item.req.reset_epoch,
            cycle, {"end fields of ", item.describe()});
      check(bout.reset_epoch == item.req.reset_epoch, cycle, {"reset epoch of ", item.describe()});
      check(bout.kind == kind_of(item.req.op), cycle,
            $sformatf("kind %0d of %s", bout.kind, item.describe()));
      check(bout.is_line == (item.req.op == L2_READ_LINE), cycle, {"length of ", item.describe()});
      check(cycle - item.accept_cycle >= HitCycles, cycle,
            $sformatf("answered %0d cycles after admission: %s", cycle - item.accept_cycle,
                      item.describe()));

      // Errors of the ingress checks pass at the hit latency
      if (!item.is_ok()) begin
        check(bout.status == item.req.status && bout.data == '0, cycle,
              $sformatf("status %0d data %h, expected %0d and zero: %s", bout.status, bout.data,
                        item.req.status, item.describe()));
        check(cycle - item.accept_cycle == HitCycles, cycle,
              $sformatf("error answered %0d cycles after admission: %s",
                        cycle - item.accept_cycle, item.describe()));
        return;
      end

      // A line's requests are decided in admission order, whatever their port
      begin
        int position;
        position = -1;
        for (int i = 0; i < admission_order.size(); i++) begin
          if (admission_order[i].line == item.line) begin
            position = i;
            break;
          end
        end
        if (position >= 0 && admission_order[position] != item) begin
          check(0, cycle, $sformatf("answered ahead of %s, admitted earlier on its line: %s",
                                    admission_order[position].describe(), item.describe()));
        end else begin
          check(position >= 0, cycle, {"answer missing from the admission order: ",
                                       item.describe()});
        end
        for (int i = 0; i < admission_order.size(); i++) begin
          if (admission_order[i] == item) begin
            admission_order.delete(i);
            break;
          end
        end
      end

      status = sau_l2_status_e'(bout.status);
      if (item.must_bus_err) begin
        check(status == L2_ST_BUS_ERR, cycle,
              {"parked on a failed fill but not answered with a bus error: ", item.describe()});
      end
      if (status == L2_ST_BUS_ERR) begin
        bus_errors_seen++;
        check(item.must_bus_err || item.may_bus_err, cycle,
              {"bus error without a failed fill of the line: ", item.describe()});
        check(bout.data == '0, cycle, {"bus error with data: ", item.describe()});
        return;
      end
      check(status == L2_ST_OK, cycle,
            $sformatf("status %0d: %s", status, item.describe()));

      // The line is busy while its invalidations are out
      check(inv_count(item.line) == 0, cycle,
            {"performed while invalidations of its line are out: ", item.describe()});

      expected = perform(item, cycle);
      check(bout.data == expected, cycle,
            $sformatf("data %h, expected %h: %s", bout.data, expected, item.describe()));
    endfunction

    // Applies a performed request to the line and returns its response data
    function bit [LineW-1:0] perform(bank_item item, int cycle);
      bit [LineW-1:0] line;
      bit [LineW-1:0] original;
      bit [LineW-1:0] data;
      int             chunk;
      int             port;
      int unsigned    mask;
      int unsigned    keep_bit;

      line   = line_value(item.line);
      original = line;
      data   = '0;
      chunk  = item.req.addr[5:4];
      port   = item.req.port;
      mask   = sharer_mask(item.line);

      case (item.req.op)
        L2_READ: begin
          for (int b = 0; b < MaskW; b++) begin
            if (item.req.mask[b]) data[b*8+:8] = line[chunk*ChunkW+b*8+:8];
          end
        end

        L2_READ_LINE: begin
          data = line;
          if (shape.is_core(port)) begin
            sharers[item.line] = mask | (1 << port);
            sharer_since[{item.line, 5'(port)}] = cycle;
          end
        end

        L2_WRITE: begin
          for (int b = 0; b < MaskW; b++) begin
            if (item.req.mask[b]) line[chunk*ChunkW+b*8+:8] = item.req.data[b*8+:8];
          end
          keep_bit = (shape.is_core(port) && item.req.keep) ? (1 << port) : 0;
          check_invalidated(item, mask & ~keep_bit, cycle);
          sharers[item.line]        = mask & keep_bit;
          must_writeback[item.line] = 1;
          may_writeback[item.line]  = 1;
        end

        default: begin
          bit [63:0] old_word;
          bit [63:0] old_value;
          bit [63:0] new_value;
          int        word;

          word     = item.req.addr[5:3];
          old_word = line[word*64+:64];
          if (item.req.size64) old_value = old_word;
          else if (item.req.addr[2]) old_value = {32'h0, old_word[63:32]};
          else old_value = {32'h0, old_word[31:0]};
          new_value = atomic_result(item.req.op, item.req.size64, old_value,
                                    item.req.data[OperandLsb+:64], item.req.data[CompareLsb+:64]);
          if (item.req.size64) line[word*64+:64] = new_value;
          else if (item.req.addr[2]) line[word*64+32+:32] = new_value[31:0];
          else line[word*64+:32] = new_value[31:0];
          data[63:0] = old_value;
          check_invalidated(item, mask, cycle);
          sharers[item.line]       = 0;
          may_writeback[item.line] = 1;
          if (line != original) must_writeback[item.line] = 1;
          atomics_done++;
        end
      endcase
      value[item.line] = line;
      return data;
    endfunction

    // Every sharer that the rules invalidate must be gone, except a core
    // that has been in reset since it became a sharer, whose invalidation
    // the bank may drop
    function void check_invalidated(bank_item item, int unsigned needed, int cycle);
      for (int p = 0; p < shape.num_cores; p++) begin
        if (needed[p]) begin
          bit excused;
          excused = reset_cycle[p] >= 0 && reset_cycle[p] >= sharer_since[{item.line, 5'(p)}];
          check(excused, cycle,
                $sformatf("answered before core %0d's copy was invalidated: %s", p,
                          item.describe()));
        end
      end
    endfunction

    // ========================================================================
    // Invalidations
    // ========================================================================
    function void invalidation_granted(int port, line_t line, int cycle);
      grants_seen++;
      check(shape.is_core(port), cycle, $sformatf("invalidation offered to accelerator port %0d",
                                                  port));
      check(sharer_mask(line)[port], cycle,
            $sformatf("invalidation of line %h to core %0d, which is not a sharer", line, port));
      inv_out[line] = inv_count(line) + 1;
    endfunction

    function void invalidation_gone(int port, line_t line, int cycle);
      inv_out[line]  = inv_count(line) - 1;
      sharers[line] &= ~(1 << port);
    endfunction

    // ========================================================================
    // Memory port
    // ========================================================================
    function void fill_requested(line_t line, int cycle);
      int set;
      fills_seen++;
      set = shape.set_of(line);
      check((line & ((1 << shape.bank_bits) - 1)) == 0, cycle,
            $sformatf("fill of line %h, which is not this bank's", line));
      check(fill_count(line) == 0, cycle,
            $sformatf("second fill of line %h while one is in flight", line));
      check(wb_count(line) == 0, cycle,
            $sformatf("fill of line %h before its write-back was answered", line));
      check(!must_writeback.exists(line) || !must_writeback[line], cycle,
            $sformatf("fill of line %h, whose written data were never written back", line));
      check(sharer_mask(line) == 0 || sharers_excused(line), cycle,
            $sformatf("fill of line %h while cores %h still hold it", line, sharer_mask(line)));
      // A set that has not yet seen more lines than its ways has evicted
      // nothing. Lines of failed fills still count, since their ways were
      // reserved while the reads were out.
      if (filled.exists(set) && filled[set].exists(line) && filled[set][line] == 2) begin
        check(filled[set].num() > shape.ways, cycle,
              $sformatf("line %h filled again although its set has evicted nothing", line));
      end
      filled[set][line] = 1;
      fill_out[line]    = fill_count(line) + 1;
    endfunction

    function bit sharers_excused(line_t line);
      for (int p = 0; p < shape.num_cores; p++) begin
        if (sharer_mask(line)[p] && !(reset_cycle[p] >= 0 &&
            reset_cycle[p] >= sharer_since[{line, 5'(p)}])) begin
          return 0;
        end
      end
      return 1;
    endfunction

    // The last beat of a fill: the line now holds the memory's copy
    function void fill_returned(line_t line, bit error, int request_cycle, int window, int cycle);
      fill_out[line] = fill_count(line) - 1;
      if (error) begin
        foreach (inflight[k]) begin
          bank_item item;
          item = inflight[k];
          if (item.line != line || !item.is_ok()) continue;
          if (item.accept_cycle < request_cycle) item.must_bus_err = 1;
          else item.may_bus_err = 1;
        end
        bus_error_until[line] = cycle + window;
        return;
      end
      if (!(lost.exists(line) && lost[line])) begin
        check(line_value(line) == memory_line(line), cycle,
              $sformatf("memory of line %h is stale when it is filled again", line));
      end
      lost[line]  = 0;
      value[line] = memory_line(line);
      sharers[line] = 0;
      filled[shape.set_of(line)][line] = 2;
    endfunction

    function void writeback_pushed(sau_l2_wb_t wb, int cycle);
      line_t line;
      line = wb.line;
      writebacks_seen++;
      check(wb.data == line_value(line), cycle,
            $sformatf("write-back of line %h carries %h, expected %h", line, wb.data,
                      line_value(line)));
      check(may_writeback.exists(line) && may_writeback[line], cycle,
            $sformatf("write-back of line %h, which was not written since its fill", line));
      must_writeback[line] = 0;
      may_writeback[line]  = 0;
      wb_out[line]         = wb_count(line) + 1;
    endfunction

    function void writeback_answered(line_t line, line_data_t data, bit error, int cycle);
      wb_out[line] = wb_count(line) - 1;
      if (error) begin
        lost[line] = 1;
      end else begin
        memory[line] = data;
        lost[line]   = 0;
      end
    endfunction

    // After a flush: no line held, no sharer, memory holds every value
    function void flushed(int cycle);
      foreach (value[line]) begin
        if (!(lost.exists(line) && lost[line])) begin
          check(memory_line(line) == value[line], cycle,
                $sformatf("line %h not in memory after the walk", line));
        end
      end
      foreach (sharers[line]) begin
        check(sharers[line] == 0 || sharers_excused(line), cycle,
              $sformatf("line %h still shared by cores %h after a flush", line, sharers[line]));
      end
      filled.delete();
    endfunction

    function void cleaned(int cycle);
      foreach (value[line]) begin
        if (!(lost.exists(line) && lost[line])) begin
          check(memory_line(line) == value[line], cycle,
                $sformatf("line %h not in memory after the clean", line));
        end
      end
    endfunction

    function int outstanding();
      return inflight.num();
    endfunction
  endclass

endpackage
