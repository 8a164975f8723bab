// ============================================================================
// sau_l2_ports.svh
// Shared L2 core and accelerator agents
// ============================================================================

typedef enum {
  L1_INVALID,
  L1_PENDING,
  L1_VALID
} l1_state_e;

class l1_line;

  l1_state_e  state;
  line_data_t data;
  l2_item     fill;
  bit         written;

endclass

// ============================================================================
// Port agent
// ============================================================================
// One request channel and one response channel. Cores carry an L1 that
// keeps the rules of the L1 obligations; accelerators have none. Responses
// are taken with random backpressure, never held low longer than max_low
// cycles in a row.
class l2_port;

  int unsigned     id;
  bit              is_core;
  l2_shared        sh;

  // Requests
  l2_item          directed      [$];
  l2_item          current;
  l2_item          outstanding   [int];
  l2_item          stores        [$];
  int              generation;
  bit              valid_drive;
  bit              was_in_reset;
  bit              in_reset;
  longint          reset_end     = -1;
  int unsigned     epoch;
  bit              epoch_used;

  // Responses
  bit              ready_drive   = 1;
  bit              hold_ready;
  int unsigned     ready_permille = 1000;
  int unsigned     max_low       = 6;
  int unsigned     low_run;
  l2_item          line_open;
  longint          accepted_beats;
  longint          recent_accepts [$];
  int unsigned     beats_this_cycle;

  // Random traffic
  bit              random_on;
  int unsigned     rate          = 500;
  int unsigned     max_out       = NumTags;
  int unsigned     error_permille;
  int unsigned     w_load        = 40;
  int unsigned     w_store       = 20;
  int unsigned     w_atomic      = 10;
  int unsigned     w_read        = 10;
  int unsigned     w_read_line   = 10;
  int unsigned     w_evict       = 3;
  bit              hot_word;
  int unsigned     hit_permille  = 300;
  bit              uncached;
  int unsigned     next_tag;

  // L1
  l1_line          l1            [line_t];

  // Statistics
  longint unsigned issued;
  longint unsigned answered;
  longint unsigned l1_hits;
  longint unsigned fills;
  longint unsigned invalidations;
  longint unsigned stalls;
  longint unsigned pending_writes;
  longint unsigned dropped_fills;

  function new(int unsigned id, l2_shared sh);
    this.id      = id;
    this.sh      = sh;
    this.is_core = id < NumCores;
  endfunction

  function int port_key();
    return int'(id) * 1024 + generation;
  endfunction

  function bit idle();
    return directed.size() == 0 && current == null && outstanding.size() == 0;
  endfunction

  function l2_item send(logic [4:0] op, logic [31:0] addr, logic size64 = 0,
                        logic [15:0] mask = '1, logic [127:0] data = '0, logic keep = 0,
                        string label = "");
    l2_item item = new(id, op, addr, size64, mask, data, keep);
    item.label = label;
    directed.push_back(item);
    return item;
  endfunction

  function bit tag_free(logic [3:0] tag, l2_item item = null);
    return !outstanding.exists(int'(tag)) && !(current != null && current != item && current.tag == tag);
  endfunction

  function bit take_tag(l2_item item);
    logic [3:0] tag;
    for (int i = 0; i < NumTags; i++) begin
      tag = 4'((next_tag + i) % NumTags);
      if (tag_free(tag, item)) begin
        item.tag = tag;
        next_tag = (int'(tag) + 1) % NumTags;
        return 1;
      end
    end
    return 0;
  endfunction

  // ==========================================================================
  // Observation
  // ==========================================================================
  function void observe(longint cycle, l2_port_sample_t s);
    beats_this_cycle = 0;
    in_reset = s.req_rst_n[id] !== 1'b1;
    if (in_reset) begin
      if (!was_in_reset) port_reset(cycle);
      sh.check(s.req_ready[id] === 1'b0, $sformatf("port %0d: req_ready_o high in its reset", id));
      sh.check(s.rsp_valid[id] === 1'b0, $sformatf("port %0d: rsp_valid_o high in its reset", id));
      was_in_reset = 1;
      line_open    = null;
      return;
    end
    if (was_in_reset) reset_end = cycle;
    was_in_reset = 0;

    // Request handshake
    if (valid_drive && s.req_ready[id] === 1'b1) begin
      handshake(current, cycle);
      current = null;
    end else if (valid_drive) begin
      stalls++;
      if (s.req_ready[id] !== 1'b0) sh.fail($sformatf("port %0d: req_ready_o unknown", id));
    end

    // Line beats leave on consecutive cycles
    if (line_open != null) begin
      sh.check(s.rsp_valid[id] === 1'b1 && s.rsp[id].kind == L2_RSP_DATA && s.rsp[id].tag == line_open.tag,
               $sformatf("port %0d: beat %0d of %s not on the cycle after the one before", id,
                         line_open.beats_seen, line_open.image()));
      if (s.rsp_valid[id] !== 1'b1) line_open = null;
    end

    // Response beat
    if (s.rsp_valid[id] === 1'b1) begin
      sau_l2_rsp_t rsp = s.rsp[id];
      if (rsp.kind != L2_RSP_INV && outstanding.exists(int'(rsp.tag))) begin
        l2_item item = outstanding[int'(rsp.tag)];
        if (item.beats_seen == 0 && item.first_visible < 0) item.first_visible = cycle;
      end
      if (s.rsp_ready[id] === 1'b1) accept(rsp, cycle);
    end else if (s.rsp_valid[id] !== 1'b0) begin
      sh.fail($sformatf("port %0d: rsp_valid_o unknown", id));
    end
  endfunction

  function void handshake(l2_item item, longint cycle);
    line_data_t placed = '0;
    byte_mask_t bytes;
    item.hs       = cycle;
    item.port_key = port_key();
    item.epoch    = epoch;
    epoch_used    = 1;
    outstanding[int'(item.tag)] = item;
    issued++;
    if (item.is_store()) stores.push_back(item);
    bytes = touched_bytes(item.op, item.addr, item.size64, item.mask);
    if (item.status == L2_ST_OK) begin
      if (item.op == 5'(L2_WRITE)) begin
        placed[128*item.addr[5:4]+:128] = item.data;
        item.write = sh.model.add_write(item.line(), int'(id), item.port_key, cycle, bytes, placed,
                                        $sformatf("write of port %0d tag %0d", id, item.tag));
      end else if (l2_is_atomic(item.op)) begin
        item.write = sh.model.add_atomic(item.line(), int'(id), item.port_key, cycle, item.op,
                                         item.size64, bytes, item.data[63:0], item.data[127:64],
                                         $sformatf("%s of port %0d tag %0d", op_name(item.op), id, item.tag));
      end
    end

    // L1 side of the request
    if (is_core) begin
      if (item.op == 5'(L2_READ_LINE)) begin
        if (!l1.exists(item.line()) || l1[item.line()].state == L1_INVALID) begin
          l1_line entry = new();
          entry.state = L1_PENDING;
          entry.fill  = item;
          l1[item.line()] = entry;
          item.l1_fill = 1;
        end
      end else if (item.op == 5'(L2_WRITE) && item.keep && item.status == L2_ST_OK &&
                   l1.exists(item.line()) && l1[item.line()].state == L1_VALID) begin
        for (int b = 0; b < 64; b++) begin
          if (bytes[b]) l1[item.line()].data[8*b+:8] = placed[8*b+:8];
        end
      end else if (item.op == 5'(L2_WRITE) && l1.exists(item.line()) &&
                   l1[item.line()].state == L1_PENDING) begin
        l1[item.line()].written = 1;
        pending_writes++;
      end
    end
  endfunction

  function void accept(sau_l2_rsp_t rsp, longint cycle);
    l2_item      item;
    int unsigned beat;
    string       where;
    longint      floor;

    if (rsp.kind == L2_RSP_INV) begin
      invalidations++;
      sh.check(is_core, $sformatf("port %0d: invalidation sent to an accelerator", id));
      sh.check(rsp.tag == '0 && rsp.status == L2_ST_OK && rsp.last === 1'b1 && rsp.data == '0,
               $sformatf("port %0d: invalidation of line 0x%07h with tag %0d status %0d last %b data 0x%032h",
                         id, rsp.line, rsp.tag, rsp.status, rsp.last, rsp.data));
      sh.invalidations[int'(rsp.line[1:0])]++;
      if (l1.exists(rsp.line) && l1[rsp.line].state == L1_VALID) l1.delete(rsp.line);
      return;
    end

    beats_this_cycle++;
    accepted_beats++;
    floor = recent_accepts.size() >= OutBeats ? recent_accepts[0] : -1;
    recent_accepts.push_back(cycle);
    if (recent_accepts.size() > OutBeats) void'(recent_accepts.pop_front());
    if (!outstanding.exists(int'(rsp.tag))) begin
      sh.fail($sformatf("port %0d: response beat with tag %0d, which has no request outstanding", id,
                        rsp.tag));
      return;
    end
    item  = outstanding[int'(rsp.tag)];
    beat  = item.beats_seen;
    where = $sformatf("port %0d: %s beat %0d", id, item.image(), beat);

    if (beat == 0) begin
      item.first_accept = cycle;
      item.entry_floor  = floor;
      // Error answers never park, so they may pass older requests
      if (item.status == L2_ST_OK) begin
        foreach (outstanding[t]) begin
          l2_item other = outstanding[t];
          if (other != item && other.status == L2_ST_OK && other.line() == item.line() &&
              other.hs < item.hs && other.beats_seen == 0)
            sh.fail($sformatf("%s answered ahead of the older %s on its line", where, other.image()));
        end
      end
      if (item.status != L2_ST_OK) begin
        sh.check(rsp.status == item.status, $sformatf("%s: status %0d, expected %s", where, rsp.status,
                                                      item.status.name()));
      end else if (rsp.status == L2_ST_BUS_ERR) begin
        sh.check(sh.bus_error_allowed(item, cycle),
                 $sformatf("%s: bus error with no failed fill of its line", where));
      end else begin
        sh.check(rsp.status == L2_ST_OK, $sformatf("%s: status %0d, expected OK", where, rsp.status));
      end
      item.got_status = rsp.status;
    end else begin
      sh.check(rsp.status == item.got_status, $sformatf("%s: status %0d differs from beat 0", where,
                                                        rsp.status));
    end
    sh.check(rsp.kind == item.kind && rsp.line == '0 && rsp.last === (beat == item.beats - 1),
             $sformatf("%s: kind %0d line 0x%07h last %b, expected kind %0d", where, rsp.kind,
                       rsp.line, rsp.last, item.kind));

    // Data that the kind fixes
    if (rsp.status != L2_ST_OK || rsp.kind == L2_RSP_ACK) begin
      sh.check(rsp.data == '0, $sformatf("%s: data 0x%032h, expected zero", where, rsp.data));
    end else if (rsp.kind == L2_RSP_ATOMIC) begin
      sh.check(item.size64 ? rsp.data[127:64] == '0 : rsp.data[127:32] == '0,
               $sformatf("%s: old value 0x%032h not zero-extended", where, rsp.data));
    end else if (item.op == 5'(L2_READ)) begin
      bit clean = 1;
      for (int b = 0; b < 16; b++) if (!item.mask[b] && rsp.data[8*b+:8] != '0) clean = 0;
      sh.check(clean, $sformatf("%s: bytes outside the mask not zero (0x%032h)", where, rsp.data));
    end

    item.rdata[128*beat+:128] = rsp.data;
    item.beats_seen++;
    item.beat_index = accepted_beats;
    if (item.beats_seen < item.beats) begin
      line_open = item;
    end else begin
      line_open = null;
      complete(item, cycle);
    end
  endfunction

  function void complete(l2_item item, longint cycle);
    bit         failed = item.got_status != L2_ST_OK;
    line_data_t placed = '0;
    byte_mask_t bytes = touched_bytes(item.op, item.addr, item.size64, item.mask);
    string      what;

    item.done_cycle = cycle;
    item.answered   = 1;
    outstanding.delete(int'(item.tag));
    answered++;
    what = $sformatf("%s of port %0d tag %0d", op_name(item.op), id, item.tag);

    if (item.status == L2_ST_OK) begin
      if (item.op == 5'(L2_WRITE)) begin
        sh.model.resolve(item.write, cycle, failed);
      end else if (l2_is_atomic(item.op)) begin
        sh.model.resolve_atomic(item.line(), item.write, cycle, item.rdata[63:0], failed,
                                $sformatf("%s (old value 0x%0h)", what, item.rdata[63:0]));
        if (!failed) sh.atomics_ok[bank_of(item.addr)]++;
      end else if (!failed && item.op == 5'(L2_READ)) begin
        placed[128*item.addr[5:4]+:128] = item.rdata[127:0];
        sh.model.add_check(item.line(), item.port_key, item.hs, item.first_accept, bytes, placed, what);
      end else if (!failed && item.op == 5'(L2_READ_LINE)) begin
        sh.model.add_check(item.line(), item.port_key, item.hs, item.first_accept, '1, item.rdata, what);
      end
    end

    // Fill of a pending L1 line
    // The fill of a line written while pending is older than that write.
    // It answers the load and the line stays invalid.
    if (item.l1_fill && l1.exists(item.line()) && l1[item.line()].fill == item) begin
      if (failed) begin
        l1.delete(item.line());
      end else if (l1[item.line()].written) begin
        l1.delete(item.line());
        dropped_fills++;
      end else begin
        l1[item.line()].state = L1_VALID;
        l1[item.line()].data  = item.rdata;
        l1[item.line()].fill  = null;
        fills++;
      end
    end
  endfunction

  // Queued and admitted requests alike are lost to the requester. The reset
  // epoch moves on only after a handshake in the current one.
  function void port_reset(longint cycle);
    if (epoch_used) epoch = (epoch + 1) % 4;
    epoch_used = 0;
    foreach (outstanding[t]) begin
      l2_item item = outstanding[t];
      item.discarded     = 1;
      item.discard_cycle = cycle;
      if (item.write != null) sh.model.discard(item.write);
    end
    outstanding.delete();
    l1.delete();
    line_open = null;
    generation++;
    sh.counters_exact = 0;
  endfunction

  function void block_reset();
    foreach (outstanding[t]) outstanding[t].discarded = 1;
    outstanding.delete();
    l1.delete();
    line_open    = null;
    current      = null;
    valid_drive  = 0;
    was_in_reset = 0;
    epoch        = 0;
    epoch_used   = 0;
    stores.delete();
    generation++;
  endfunction

  // ==========================================================================
  // Planning
  // ==========================================================================
  function void plan(longint next_cycle, bit block_in_reset);
    if (hold_ready) begin
      ready_drive = 0;
    end else if (ready_permille >= 1000 || low_run >= max_low) begin
      ready_drive = 1;
    end else begin
      ready_drive = $urandom_range(999) < ready_permille;
    end
    low_run = ready_drive ? 0 : low_run + 1;

    if (block_in_reset) begin
      valid_drive = 0;
      return;
    end

    // Loads that hit use no channel, so they go on beside the requests
    if (is_core && random_on && !in_reset && $urandom_range(999) < hit_permille) l1_load(next_cycle - 1);
    if (current == null) begin
      if (directed.size() > 0) begin
        if (directed[0].tag_fixed() ? tag_free(directed[0].tag, directed[0]) : take_tag(directed[0])) begin
          current = directed.pop_front();
        end
      end else if (random_on && outstanding.size() < max_out && $urandom_range(999) < rate) begin
        current = is_core ? core_item(next_cycle - 1) : accelerator_item();
        if (current != null && !take_tag(current)) current = null;
      end
      if (current != null) current.presented = next_cycle;
    end
    valid_drive = current != null;
  endfunction

  // ==========================================================================
  // Random requests
  // ==========================================================================
  function logic [15:0] random_mask();
    logic [15:0] mask;
    if (error_permille > 0 && $urandom_range(999) < error_permille) return '0;
    case ($urandom_range(3))
      0: mask = '1;
      1: mask = 16'hff << (8 * $urandom_range(1));
      default: mask = 16'($urandom());
    endcase
    if (mask == '0) mask = 16'h0001;
    return mask;
  endfunction

  function logic [127:0] random_data();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function l2_item make(logic [4:0] op, logic [31:0] addr, logic size64 = 0, logic [15:0] mask = '1,
                        logic [127:0] data = '0, logic keep = 0);
    l2_item item = new(id, op, addr, size64, mask, data, keep);
    return item;
  endfunction

  function l2_item atomic_item(line_t line);
    logic        size64 = $urandom_range(1);
    logic [4:0]  op = 5'($urandom_range(9));
    logic [31:0] addr;
    logic [63:0] operand;
    logic [63:0] compare;
    if (hot_word) addr = line_address(line);
    else if (size64) addr = line_address(line) | 32'({$urandom_range(7), 3'd0});
    else addr = line_address(line) | 32'({$urandom_range(15), 2'd0});
    if (error_permille > 0 && $urandom_range(999) < error_permille) addr[1:0] = 2'($urandom_range(3, 1));
    operand = {$urandom(), $urandom()};
    if ($urandom_range(1)) operand = 64'($urandom_range(15));
    compare = {$urandom(), $urandom()};
    if (op == 5'(L2_CAS) && is_core && l1.exists(line) && l1[line].state == L1_VALID)
      compare = l1[line].data[8*{addr[5:3], 3'd0}+:64];
    if (!size64) compare[63:32] = $urandom();
    return make(op, addr, size64, '1, {compare, operand}, 0);
  endfunction

  function l2_item error_item(line_t line);
    logic [4:0] op;
    do op = 5'($urandom()); while (l2_is_known(op));
    return make(op, line_address(line), 0, 16'($urandom()), random_data(), 0);
  endfunction

  function l2_item accelerator_item();
    line_t       line = sh.random_line();
    int unsigned pick;
    pick = $urandom_range(w_read + w_read_line + w_store + w_atomic - 1);
    if (error_permille > 0 && $urandom_range(999) < error_permille / 2) return error_item(line);
    if (pick < w_read)
      return make(L2_READ, line_address(line) | 32'({$urandom_range(3), 4'd0}), 0, random_mask());
    pick -= w_read;
    if (pick < w_read_line) return make(L2_READ_LINE, line_address(line));
    pick -= w_read_line;
    if (pick < w_store)
      return make(L2_WRITE, line_address(line) | 32'({$urandom_range(3), 4'd0}), 0, random_mask(),
                 random_data());
    return atomic_item(line);
  endfunction

  function void l1_load(longint cycle);
    line_t       valid_lines[$];
    line_t       line;
    int unsigned word;
    byte_mask_t  bytes = '0;
    foreach (l1[l]) if (l1[l].state == L1_VALID) valid_lines.push_back(l);
    if (valid_lines.size() == 0) return;
    line = valid_lines[$urandom_range(valid_lines.size() - 1)];
    word = $urandom_range(7);
    bytes[8*word+:8] = 8'hff;
    sh.model.add_check(line, -1, cycle, cycle + 1, bytes, l1[line].data, $sformatf("L1 hit of core %0d", id), int'(id));
    l1_hits++;
  endfunction

  // Loads that hit are checked here and send nothing
  function l2_item core_item(longint cycle);
    line_t       line = sh.random_line();
    int unsigned pick;
    bit          valid;
    valid = l1.exists(line) && l1[line].state == L1_VALID;
    if (uncached) return accelerator_item();
    if (error_permille > 0 && $urandom_range(999) < error_permille / 2) return error_item(line);
    pick = $urandom_range(w_load + w_store + w_atomic + w_read + w_evict - 1);
    if (pick < w_load) begin
      if (valid) begin
        int unsigned word = $urandom_range(7);
        byte_mask_t  bytes = '0;
        bytes[8*word+:8] = 8'hff;
        sh.model.add_check(line, -1, cycle, cycle + 1, bytes, l1[line].data,
                           $sformatf("L1 hit of core %0d", id), int'(id));
        l1_hits++;
        return null;
      end
      if (l1.exists(line)) return null;
      return make(L2_READ_LINE, line_address(line));
    end
    pick -= w_load;
    if (pick < w_store)
      return make(L2_WRITE, line_address(line) | 32'({$urandom_range(3), 4'd0}), 0, random_mask(),
                 random_data(), valid);
    pick -= w_store;
    if (pick < w_atomic) return atomic_item(line);
    pick -= w_atomic;
    if (pick < w_read)
      return make(L2_READ, line_address(line) | 32'({$urandom_range(3), 4'd0}), 0, random_mask());
    if (valid) l1.delete(line);
    return null;
  endfunction

endclass
