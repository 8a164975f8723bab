// ============================================================================
// sau_l2_model_pkg.sv
// Shared L2 transaction-level reference model
// ============================================================================
package sau_l2_model_pkg;

  import sau_l2_pkg::*;

  // ==========================================================================
  // Full-size figures
  // ==========================================================================
  localparam int unsigned NumPorts    = 20;
  localparam int unsigned NumCores    = 16;
  localparam int unsigned NumBanks    = 4;
  localparam int unsigned NumSets     = 64;
  localparam int unsigned NumWays     = 8;
  localparam int unsigned NumTrackers = 8;
  localparam int unsigned NumTags     = 16;
  localparam int unsigned OutBeats    = 8;
  localparam int unsigned HitLatency  = 7;
  localparam int unsigned MissLatency = 9;

  // Miss issue: decision after the handshake, ARVALID after the decision,
  // and the most cycles from the decision to ARVALID that the plan allows
  localparam int unsigned DecisionDepth = 4;
  localparam int unsigned ArAfterDecide = 2;
  localparam int unsigned ArIssueLimit  = 3;

  // Drain: the request is registered, so the flip comes one cycle after the
  // rise, an idle port acknowledges two cycles after it, and an
  // acknowledgment may still come in the first two low cycles
  localparam int          DrainFlipDelay = 1;
  localparam int          DrainIdleAck   = 2;
  localparam int          DrainLowAcks   = 2;

  localparam longint Never = 64'sh3fff_ffff_ffff_ffff;
  localparam longint Past  = -1000;

  typedef logic [LineAddrW-1:0] line_t;
  typedef logic [LineW-1:0] line_data_t;
  typedef logic [63:0] byte_mask_t;

  // ==========================================================================
  // Address and opcode helpers
  // ==========================================================================
  function automatic line_t line_of(logic [31:0] addr);
    return addr[31:6];
  endfunction

  function automatic int unsigned bank_of(logic [31:0] addr);
    return int'(addr[7:6]);
  endfunction

  function automatic int unsigned set_of(logic [31:0] addr);
    return int'(addr[13:8]);
  endfunction

  function automatic logic [31:0] line_address(line_t line);
    return {line, 6'd0};
  endfunction

  // Line address of a bank, set and tag
  function automatic line_t make_line(int unsigned bank, int unsigned set, int unsigned tag);
    return line_t'({tag[17:0], set[5:0], bank[1:0]});
  endfunction

  function automatic sau_l2_status_e expected_status(logic [4:0] op, logic [31:0] addr,
                                                      logic size64, logic [MaskW-1:0] mask);
    if (!l2_is_known(op)) return L2_ST_BAD_OP;
    if (l2_is_atomic(op)) begin
      if (size64 && addr[2:0] != 3'd0) return L2_ST_MISALIGNED;
      if (!size64 && addr[1:0] != 2'd0) return L2_ST_MISALIGNED;
      return L2_ST_OK;
    end
    if ((op == 5'(L2_READ) || op == 5'(L2_WRITE)) && mask == '0) return L2_ST_EMPTY_MASK;
    return L2_ST_OK;
  endfunction

  function automatic sau_l2_kind_e expected_kind(logic [4:0] op);
    if (op == 5'(L2_READ) || op == 5'(L2_READ_LINE)) return L2_RSP_DATA;
    if (l2_is_atomic(op)) return L2_RSP_ATOMIC;
    return L2_RSP_ACK;
  endfunction

  function automatic int unsigned expected_beats(logic [4:0] op);
    return (op == 5'(L2_READ_LINE)) ? 4 : 1;
  endfunction

  // Bytes of the line that a request reads or writes
  function automatic byte_mask_t touched_bytes(logic [4:0] op, logic [31:0] addr, logic size64,
                                               logic [MaskW-1:0] mask);
    byte_mask_t bytes = '0;
    if (l2_is_atomic(op)) begin
      if (size64) bytes[{addr[5:3], 3'd0}+:8] = 8'hff;
      else bytes[{addr[5:2], 2'd0}+:4] = 4'hf;
    end else if (op == 5'(L2_READ_LINE)) begin
      bytes = '1;
    end else begin
      bytes[{addr[5:4], 4'd0}+:16] = mask;
    end
    return bytes;
  endfunction

  function automatic string op_name(logic [4:0] op);
    sau_l2_op_e known;
    if (!l2_is_known(op)) return $sformatf("op 0x%02h", op);
    known = sau_l2_op_e'(op);
    return known.name();
  endfunction

  // ==========================================================================
  // Atomics
  // ==========================================================================
  // Written from the opcode table, apart from the design's ALU. A 32-bit
  // atomic works on the low 32 bits of old, operand and compare.
  function automatic logic [63:0] atomic_new(logic [4:0] op, logic size64, logic [63:0] old,
                                             logic [63:0] operand, logic [63:0] compare);
    logic [63:0] result;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    if (size64) begin
      a = old;
      b = operand;
      c = compare;
    end else begin
      a = {32'd0, old[31:0]};
      b = {32'd0, operand[31:0]};
      c = {32'd0, compare[31:0]};
    end
    case (op)
      5'h00: result = a + b;
      5'h01: result = a & b;
      5'h02: result = a | b;
      5'h03: result = a ^ b;
      5'h04: result = b;
      5'h05: result = (a == c) ? b : a;
      5'h06, 5'h07: begin
        bit a_less;
        if (size64) a_less = $signed(a) < $signed(b);
        else a_less = $signed(a[31:0]) < $signed(b[31:0]);
        result = ((op == 5'h06) == a_less) ? a : b;
      end
      5'h08: result = (a < b) ? a : b;
      5'h09: result = (a > b) ? a : b;
      default: result = a;
    endcase
    if (!size64) result[63:32] = '0;
    return result;
  endfunction

  // ==========================================================================
  // Results
  // ==========================================================================
  class l2_scoreboard;

    longint unsigned passed;
    longint unsigned failed;
    int unsigned     max_errors = 20;
    bit              stop_requested;
    bit              reported;
    string           first_failure;

    function new();
      void'($value$plusargs("MAX_ERRORS=%d", max_errors));
    endfunction

    function void pass();
      passed++;
    endfunction

    function void fail(string text);
      failed++;
      if (first_failure == "") first_failure = text;
      $error("%s", text);
      if (failed >= longint'(max_errors)) stop_requested = 1;
    endfunction

    function void check(bit condition, string text);
      if (condition) pass();
      else fail(text);
    endfunction

    function void report();
      if (reported) return;
      reported = 1;
      if (failed > 0) $display("first failure: %s", first_failure);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed > 0 || passed == 0) begin
        $fatal(1, "test failed: %0d mismatches, %0d checks passed", failed, passed);
      end
    endfunction

  endclass

  // ==========================================================================
  // Memory behind the AXI port
  // ==========================================================================
  // A line never written holds a hash of its address and the run's salt.
  int unsigned memory_salt;

  function automatic line_data_t initial_line(line_t line);
    line_data_t  data;
    logic [31:0] word;
    for (int w = 0; w < 16; w++) begin
      word = {line[25:0], 6'(w)} * 32'h9e37_79b1 ^ memory_salt;
      word = word ^ (word >> 15);
      word = word * 32'h85eb_ca6b;
      data[32*w+:32] = word ^ (word >> 13);
    end
    return data;
  endfunction

  class l2_memory;

    line_data_t      lines[line_t];

    function new();
      memory_salt = $urandom();
    endfunction

    function line_data_t read(line_t line);
      if (lines.exists(line)) return lines[line];
      return initial_line(line);
    endfunction

    function void write(line_t line, line_data_t data);
      lines[line] = data;
    endfunction

  endclass

  // ==========================================================================
  // Writes and reads of one line
  // ==========================================================================
  // A write is performed somewhere between its handshake (start) and the
  // acceptance of its response (finish). A write discarded by a reset may or
  // may not have been performed and is kept as a possible value forever; an
  // atomic discarded so has an unknown value (wild).
  class l2_write;

    int unsigned id;
    line_t       line;
    int          port;
    int          port_key;
    longint      start;
    longint      finish;
    bit          definite;
    bit          resolved;
    bit          wild;
    bit          dropped;
    bit          atomic;
    logic [4:0]  op;
    logic        size64;
    logic [63:0] operand;
    logic [63:0] compare;
    byte_mask_t  mask;
    line_data_t  data;
    string       what;

    // Atomics that read this write's value and changed it
    byte_mask_t  reader_read    [$];
    byte_mask_t  reader_changed [$];
    string       reader_what    [$];

  endclass

  class l2_check;

    line_t      line;
    int         port_key;
    longint     start;
    longint     finish;
    byte_mask_t mask;
    line_data_t data;
    string      what;
    l2_write    own;
    int         l1_port = -1;

  endclass

  class l2_line;

    line_t   addr;
    l2_write history[64][$];
    l2_write pending[$];
    l2_check checks[$];
    longint  last_clean;

  endclass

  // ==========================================================================
  // Line order model
  // ==========================================================================
  // Every value read must come from a write that may be the latest one at
  // some point of the reader's window. A write W is ruled out when another
  // write W2 surely follows W and surely precedes the reader. "Surely
  // precedes" holds when the first finished before the second started, or
  // when both are requests of one port (one reset epoch) to one line, in
  // handshake order. Checks wait until every write that could precede them
  // is resolved.
  class l2_model;

    l2_scoreboard sb;
    l2_memory     mem;
    l2_line       lines[line_t];
    int unsigned  next_id;
    longint       now;
    longint unsigned checked_bytes;
    longint unsigned checked_reads;
    longint unsigned chained_atomics;

    function new(l2_scoreboard sb, l2_memory mem);
      this.sb  = sb;
      this.mem = mem;
    endfunction

    function l2_line get_line(line_t line);
      l2_line  entry;
      l2_write init;
      if (lines.exists(line)) return lines[line];
      entry      = new();
      entry.addr = line;
      init       = new_write(-1, -1, Past - 1, '1, mem.read(line), "memory contents");
      init.finish   = Past;
      init.resolved = 1;
      for (int b = 0; b < 64; b++) entry.history[b].push_back(init);
      lines[line] = entry;
      return entry;
    endfunction

    function l2_write new_write(int port, int port_key, longint start, byte_mask_t mask,
                                line_data_t data, string what);
      l2_write write = new();
      write.id       = next_id++;
      write.port     = port;
      write.port_key = port_key;
      write.start    = start;
      write.finish   = Never;
      write.definite = 1;
      write.mask     = mask;
      write.data     = data;
      write.what     = what;
      return write;
    endfunction

    // Histories stay in start order
    function void insert(l2_line entry, l2_write write);
      for (int b = 0; b < 64; b++) begin
        int position;
        if (!write.mask[b]) continue;
        position = entry.history[b].size();
        while (position > 0 && entry.history[b][position-1].start > write.start) position--;
        entry.history[b].insert(position, write);
      end
    endfunction

    // ========================================================================
    // Operations
    // ========================================================================
    function l2_write add_write(line_t line, int port, int port_key, longint start,
                                byte_mask_t mask, line_data_t data, string what);
      l2_line  entry = get_line(line);
      l2_write write = new_write(port, port_key, start, mask, data, what);
      write.line = line;
      insert(entry, write);
      entry.pending.push_back(write);
      return write;
    endfunction

    function l2_write add_atomic(line_t line, int port, int port_key, longint start,
                                 logic [4:0] op, logic size64, byte_mask_t mask,
                                 logic [63:0] operand, logic [63:0] compare, string what);
      l2_write write = add_write(line, port, port_key, start, mask, '0, what);
      write.atomic  = 1;
      write.op      = op;
      write.size64  = size64;
      write.operand = operand;
      write.compare = compare;
      return write;
    endfunction

    // A write answered: performed, or dropped when answered with an error
    function void resolve(l2_write write, longint finish, bit dropped);
      write.finish   = finish;
      write.resolved = 1;
      write.dropped  = dropped;
      remove_pending(write);
    endfunction

    // An atomic answered with its old value; its own check goes first
    function void resolve_atomic(line_t line, l2_write write, longint finish, logic [63:0] old,
                                 bit dropped, string what);
      l2_check    check;
      line_data_t old_line = '0;
      logic [63:0] result;
      int unsigned first;
      first = 0;
      while (!write.mask[first]) first++;
      if (write.size64) old_line[8*first+:64] = old;
      else old_line[8*first+:32] = old[31:0];
      result = atomic_new(write.op, write.size64, old, write.operand, write.compare);
      write.data = '0;
      if (write.size64) write.data[8*first+:64] = result;
      else write.data[8*first+:32] = result[31:0];
      if (!dropped) begin
        check        = new();
        check.line   = line;
        check.port_key = write.port_key;
        check.start  = write.start;
        check.finish = finish;
        check.mask   = write.mask;
        check.data   = old_line;
        check.what   = what;
        check.own    = write;
        add_check_object(check);
      end
      resolve(write, finish, dropped);
    endfunction

    // A request discarded by a reset may or may not take effect
    function void discard(l2_write write);
      write.finish   = Never;
      write.resolved = 1;
      write.definite = 0;
      if (write.atomic) write.wild = 1;
      remove_pending(write);
    endfunction

    function void remove_pending(l2_write write);
      l2_line entry;
      if (!lines.exists(write.line)) return;
      entry = lines[write.line];
      foreach (entry.pending[i]) begin
        if (entry.pending[i] == write) begin
          entry.pending.delete(i);
          break;
        end
      end
      process(entry);
    endfunction

    // An L1 hit names its core, whose own writes it may show even when the
    // write is later answered with an error
    function void add_check(line_t line, int port_key, longint start, longint finish,
                            byte_mask_t mask, line_data_t data, string what, int l1_port = -1);
      l2_check check = new();
      check.l1_port  = l1_port;
      check.line     = line;
      check.port_key = port_key;
      check.start    = start;
      check.finish   = finish;
      check.mask     = mask;
      check.data     = data;
      check.what     = what;
      add_check_object(check);
    endfunction

    function void add_check_object(l2_check check);
      l2_line entry = get_line(check.line);
      entry.checks.push_back(check);
      process(entry);
    endfunction

    // ========================================================================
    // Checking
    // ========================================================================
    function bit ready_to_check(l2_line entry, l2_check check);
      foreach (entry.pending[i]) begin
        if (entry.pending[i] != check.own && entry.pending[i].start < check.finish) return 0;
      end
      return 1;
    endfunction

    function void process(l2_line entry);
      int i = 0;
      while (i < entry.checks.size()) begin
        if (ready_to_check(entry, entry.checks[i])) begin
          run_check(entry, entry.checks[i]);
          entry.checks.delete(i);
        end else begin
          i++;
        end
      end
    endfunction

    // Writes that may hold byte b's value for the reader
    function void candidates(l2_line entry, l2_check check, int b, ref l2_write found[$]);
      longint latest_start = Past - 2;
      longint port_start[int];
      logic [7:0] value = check.data[8*b+:8];

      // Writes that surely precede the reader
      for (int i = 0; i < entry.history[b].size(); i++) begin
        l2_write other = entry.history[b][i];
        if (other.start >= check.finish) break;
        if (other == check.own || !other.resolved || !other.definite || other.dropped) continue;
        if (other.finish <= check.start ||
            (check.port_key >= 0 && other.port_key == check.port_key && other.start < check.start)) begin
          if (other.start > latest_start) latest_start = other.start;
          if (other.port_key >= 0) begin
            if (!port_start.exists(other.port_key) || port_start[other.port_key] < other.start)
              port_start[other.port_key] = other.start;
          end
        end
      end

      // Writes not surely overwritten before the reader
      found.delete();
      for (int i = 0; i < entry.history[b].size(); i++) begin
        l2_write write = entry.history[b][i];
        if (write.start >= check.finish) break;
        if (write == check.own || !write.resolved) continue;
        if (write.dropped && !(check.l1_port >= 0 && write.port == check.l1_port)) continue;
        if (check.port_key >= 0 && write.port_key == check.port_key && write.start > check.start)
          continue;
        if (!write.wild && write.data[8*b+:8] !== value) continue;
        if (write.finish <= latest_start) continue;
        if (write.port_key >= 0 && port_start.exists(write.port_key) &&
            write.start < port_start[write.port_key])
          continue;
        found.push_back(write);
      end
    endfunction

    function void run_check(l2_line entry, l2_check check);
      l2_write    found[$];
      l2_write    source;
      bit         unique_source = 1;
      bit         ok = 1;
      string      bad = "";
      int         bad_byte = -1;
      line_data_t latest;

      for (int b = 0; b < 64; b++) begin
        if (!check.mask[b]) continue;
        candidates(entry, check, b, found);
        checked_bytes++;
        if (found.size() == 0) begin
          if (ok) begin
            bad      = $sformatf("byte %0d is 0x%02h", b, check.data[8*b+:8]);
            bad_byte = b;
          end
          ok = 0;
          unique_source = 0;
        end else if (found.size() > 1) begin
          unique_source = 0;
        end else if (source == null) begin
          source = found[0];
        end else if (source != found[0]) begin
          unique_source = 0;
        end
      end
      checked_reads++;
      if (!ok) begin
        sb.fail($sformatf("%s on line 0x%07h (window %0d to %0d): %s, which no write may hold then; %s",
                          check.what, entry.addr, check.start, check.finish, bad,
                          history_image(entry, check, bad_byte)));
        return;
      end
      sb.pass();

      // Two atomics may not both change the value that they both read
      if (check.own != null && unique_source && source != null) begin
        byte_mask_t changed = '0;
        for (int b = 0; b < 64; b++) begin
          if (check.mask[b] && check.own.data[8*b+:8] !== check.data[8*b+:8]) changed[b] = 1;
        end
        chained_atomics++;
        foreach (source.reader_read[i]) begin
          if ((source.reader_changed[i] & check.mask) != '0 && (changed & source.reader_read[i]) != '0)
          begin
            sb.fail($sformatf("%s and %s both read the value of %s on line 0x%07h and both changed it",
                              check.what, source.reader_what[i], source.what, entry.addr));
            return;
          end
        end
        if (changed != '0) begin
          source.reader_read.push_back(check.mask);
          source.reader_changed.push_back(changed);
          source.reader_what.push_back(check.what);
        end
      end
    endfunction

    function string history_image(l2_line entry, l2_check check, int b);
      string text = "writes:";
      for (int i = 0; i < entry.history[b].size(); i++) begin
        l2_write write = entry.history[b][i];
        if (write.start >= check.finish + 50) break;
        text = {text, $sformatf(" [%s 0x%02h %0d..%0d%s%s]", write.what, write.data[8*b+:8], write.start,
                                write.finish, write.definite ? "" : " maybe", write.dropped ? " dropped" : "")};
      end
      return text;
    endfunction

    // ========================================================================
    // Resets, lost write-backs and pruning
    // ========================================================================
    // After a block reset every line holds what the memory holds.
    function void block_reset();
      foreach (lines[line]) begin
        l2_line entry = lines[line];
        while (entry.pending.size() > 0) begin
          l2_write write = entry.pending.pop_front();
          write.finish   = Never;
          write.resolved = 1;
          write.definite = 0;
          if (write.atomic) write.wild = 1;
        end
        process(entry);
      end
      lines.delete();
    endfunction

    // A write-back answered with an error left older data in memory, which a
    // later fill returns. Where the line may have stayed valid (a clean
    // step), that value may appear at any later time.
    function void lost_writeback(line_t line, line_data_t stale, longint start, longint finish,
                                 bit sure);
      l2_line  entry = get_line(line);
      l2_write write = new_write(-1, -1, start, '1, stale, "write-back lost");
      write.line     = line;
      write.resolved = 1;
      write.definite = sure;
      write.finish   = sure ? finish : Never;
      insert(entry, write);
      process(entry);
    endfunction

    // Drop writes surely overwritten before every reader still to come
    function void prune(longint oldest_reader);
      foreach (lines[line]) begin
        l2_line entry = lines[line];
        if (entry.checks.size() > 0 || entry.pending.size() > 0) continue;
        for (int b = 0; b < 64; b++) begin
          longint latest_start = Past - 2;
          for (int i = 0; i < entry.history[b].size(); i++) begin
            l2_write other = entry.history[b][i];
            if (other.resolved && other.definite && !other.dropped && other.finish <= oldest_reader &&
                other.start > latest_start)
              latest_start = other.start;
          end
          for (int i = entry.history[b].size() - 1; i >= 0; i--) begin
            l2_write write = entry.history[b][i];
            if (write.dropped || (write.definite && write.finish <= latest_start))
              entry.history[b].delete(i);
          end
        end
      end
    endfunction

    function bit idle();
      foreach (lines[line]) begin
        if (lines[line].checks.size() > 0 || lines[line].pending.size() > 0) return 0;
      end
      return 1;
    endfunction

    function void report_open();
      foreach (lines[line]) begin
        l2_line entry = lines[line];
        foreach (entry.pending[i])
          sb.fail($sformatf("line 0x%07h: %s never answered", line, entry.pending[i].what));
        foreach (entry.checks[i])
          sb.fail($sformatf("line 0x%07h: %s never checked", line, entry.checks[i].what));
      end
    endfunction

  endclass

endpackage
