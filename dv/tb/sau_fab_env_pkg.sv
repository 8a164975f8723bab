// ============================================================================
// sau_fab_env_pkg.sv
// Fabric testbench agents, scoreboard and tests
// ============================================================================
package sau_fab_env_pkg;

  import sau_pkg::*;
  import sau_tb_types_pkg::*;
  import sau_ref_model_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int unsigned NumSources    = NumReq;
  localparam int unsigned NumLocks      = 256;
  localparam int unsigned NumWords      = 4096;
  localparam int unsigned NumTags       = 64;
  localparam int unsigned TableSize     = 64;
  localparam int unsigned DoorbellCount = 32;
  localparam int unsigned QuietCycles   = 8;
  localparam int unsigned ChannelDelay  = 7;

  // APB register offsets
  localparam logic [11:0] RegId         = 12'h000;
  localparam logic [11:0] RegConfig     = 12'h004;
  localparam logic [11:0] RegCtrl       = 12'h008;
  localparam logic [11:0] RegCmd        = 12'h010;
  localparam logic [11:0] RegCmdStatus  = 12'h014;
  localparam logic [11:0] RegInspect0   = 12'h018;
  localparam logic [11:0] RegInspect1   = 12'h01c;
  localparam logic [11:0] RegTimeLo     = 12'h020;
  localparam logic [11:0] RegTimeHi     = 12'h024;
  localparam logic [11:0] RegIrqStatus  = 12'h030;
  localparam logic [11:0] RegWaitLimit  = 12'h040;
  localparam logic [11:0] RegHoldLimit  = 12'h050;
  localparam logic [11:0] RegEventLevel = 12'h060;
  localparam logic [11:0] RegEventLock  = 12'h064;
  localparam logic [11:0] RegEventWait  = 12'h068;
  localparam logic [11:0] RegClassEvent = 12'h070;
  localparam logic [11:0] RegReflagged  = 12'h080;
  localparam logic [11:0] RegClassMap   = 12'h100;

  // ==========================================================================
  // Request item
  // ==========================================================================
  class sau_fab_item;

    sau_req_t    req;
    int          source     = -1;
    logic [5:0]  tag;
    bit          fixed_tag;
    bit          on_channel;
    longint      issue_cycle = -1;
    longint      hs_cycle    = -1;
    longint      rsp_cycle   = -1;
    sau_rsp_t    rsp;
    bit          done;
    bit          killed;
    bit          discarded;

    function new(sau_op_e op = OP_FETCH_ADD, logic size64 = 1'b1,
                 logic [15:0] addr = '0, logic [63:0] data = '0,
                 logic [63:0] cmp = '0);
      req.op     = op;
      req.size64 = size64;
      req.addr   = addr;
      req.data   = data;
      req.cmp    = cmp;
    endfunction

    function bit is_lock();
      return req.op inside {OP_TAKE, OP_RELEASE, OP_CANCEL};
    endfunction

    function logic [7:0] lock();
      return req.addr[7:0];
    endfunction

    function string image();
      return $sformatf("source %0d tag %0d op=0x%02h size64=%0b addr=0x%04h data=0x%016h cmp=0x%016h",
                       source, tag, req.op, req.size64, req.addr, req.data, req.cmp);
    endfunction

  endclass

  // ==========================================================================
  // APB item
  // ==========================================================================
  class sau_apb_item;

    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    bit          slverr;
    bit          done;
    bit          aborted;
    longint      end_cycle = -1;

    function new(bit write = 0, logic [11:0] addr = '0, logic [31:0] wdata = '0);
      this.write = write;
      this.addr  = addr;
      this.wdata = wdata;
    endfunction

  endclass

  // ==========================================================================
  // Program knobs
  // ==========================================================================
  class sau_fab_knobs;

    // Mix of the random program, in relative weights
    int unsigned weight_atomic = 50;
    int unsigned weight_lock   = 25;
    int unsigned weight_db     = 10;
    int unsigned weight_error  = 5;
    int unsigned weight_time   = 2;

    // Idle cycles between requests of one source, in percent
    int unsigned gap_pct       = 60;

    // Memory addresses
    int unsigned hot_words     = 8;
    int unsigned hot_pct       = 40;
    int unsigned word_base     = 0;

    // Locks
    int unsigned lock_pool     = 12;
    int unsigned lock_base     = 0;
    int unsigned hold_min      = 2;
    int unsigned hold_max      = 40;
    int unsigned patience_min  = 20;
    int unsigned patience_max  = 400;
    int unsigned cancel_pct    = 15;

    // Outstanding requests per source
    int unsigned max_inflight  = 4;

  endclass

  // ==========================================================================
  // Shared state
  // ==========================================================================
  typedef struct {
    longint      cycle;
    int unsigned source;
    logic [7:0]  lock;
    logic [7:0]  ticket;
  } sau_msg_rec_t;

  typedef struct {
    longint      cycle;
    int unsigned requester;
  } sau_ack_rec_t;

  typedef struct {
    logic [7:0]  lock;
    int unsigned requester;
  } sau_abandon_t;

  class sau_fab_shared;

    longint            cycle;
    logic [63:0]       time_guess;
    bit                recovering [NumLocks];

    // Event logs for directed checks
    sau_msg_rec_t      messages [$];
    sau_ack_rec_t      acks [$];
    longint            ready_low [$];
    longint            rsp_valid [$];
    longint            starve_high [$];

    mailbox #(sau_abandon_t) abandoned = new();

    function void clear_logs();
      messages.delete();
      acks.delete();
      ready_low.delete();
      rsp_valid.delete();
      starve_high.delete();
    endfunction

  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  typedef enum int {
    GRP_READY,
    GRP_CHANNEL,
    GRP_DRAIN,
    GRP_TIME,
    GRP_DB_IRQ,
    GRP_SUP_IRQ,
    GRP_STARVE,
    GRP_APB,
    GRP_COUNT
  } sau_fab_group_e;

  class sau_fab_scoreboard;

    sau_ref_model    model;
    bit              enabled [GRP_COUNT];
    string           group_name [GRP_COUNT];
    longint unsigned passed;
    longint unsigned failed;
    longint unsigned compared_cycles;
    int unsigned     max_errors = 50;
    bit              stop_requested;
    bit              reported;

    // Transfer left on the channel in the previous cycle
    bit              held_valid;
    sau_fab_rsp_t    held_rsp;

    function new();
      model = new();
      group_name[GRP_READY]   = "READY";
      group_name[GRP_CHANNEL] = "CHANNEL";
      group_name[GRP_DRAIN]   = "DRAIN";
      group_name[GRP_TIME]    = "TIME";
      group_name[GRP_DB_IRQ]  = "DB_IRQ";
      group_name[GRP_SUP_IRQ] = "SUP_IRQ";
      group_name[GRP_STARVE]  = "STARVE";
      group_name[GRP_APB]     = "APB";
      for (int g = 0; g < GRP_COUNT; g++) begin
        enabled[g] = !$test$plusargs({"NOCHECK_", group_name[g]});
      end
      void'($value$plusargs("MAX_ERRORS=%d", max_errors));
    endfunction

    function void pass();
      passed++;
    endfunction

    function void fail(string text);
      failed++;
      $error("%s", text);
      if (failed >= longint'(max_errors)) stop_requested = 1;
    endfunction

    function void check(bit condition, string text);
      if (condition) pass();
      else fail(text);
    endfunction

    function void compare_bit(longint cycle, string port, logic expected, logic seen);
      if (seen === expected) pass();
      else fail($sformatf("cycle %0d port %s: expected %b seen %b", cycle, port, expected, seen));
    endfunction

    // ========================================================================
    // Per-cycle comparison
    // ========================================================================
    function void compare(longint cycle, sau_fab_in_t in, sau_fab_out_t out);
      sau_fab_out_t expected;

      expected = model.predict_channel(in);
      compared_cycles++;

      if (enabled[GRP_READY])
        compare_bit(cycle, "fab_req_ready_o", expected.req_ready, out.req_ready);
      if (enabled[GRP_CHANNEL]) compare_channel(cycle, in, out, expected);

      if (enabled[GRP_DRAIN]) begin
        for (int r = 0; r < NumSources; r++) begin
          compare_bit(cycle, $sformatf("drain_req_o[%0d]", r), expected.drain_req[r], out.drain_req[r]);
        end
      end
      if (enabled[GRP_TIME] && model.time_base_known()) begin
        if (out.time_base === expected.time_base) pass();
        else fail($sformatf("cycle %0d port time_o: expected 0x%016h seen 0x%016h",
                            cycle, expected.time_base, out.time_base));
      end
      if (enabled[GRP_DB_IRQ]) begin
        for (int k = 0; k < NumCores; k++) begin
          compare_bit(cycle, $sformatf("db_irq_o[%0d]", k), expected.db_irq[k], out.db_irq[k]);
        end
      end
      if (enabled[GRP_SUP_IRQ]) compare_bit(cycle, "sup_irq_o", expected.sup_irq, out.sup_irq);
      if (enabled[GRP_STARVE])  compare_bit(cycle, "starve_o", expected.starve, out.starve);

      if (enabled[GRP_APB] && in.psel === 1'b1 && in.penable === 1'b1) begin
        compare_bit(cycle, "pready_o", expected.pready, out.pready);
        if (expected.pready === 1'b1 && out.pready === 1'b1) begin
          compare_bit(cycle, "pslverr_o", expected.pslverr, out.pslverr);
          if (!in.pwrite) begin
            if (out.prdata === expected.prdata) pass();
            else fail($sformatf("cycle %0d port prdata_o (paddr 0x%03h): expected 0x%08h seen 0x%08h",
                                cycle, in.paddr, expected.prdata, out.prdata));
          end
        end
      end

      // Channel state for the stability check of the next cycle
      held_valid        = in.rst_n === 1'b1 && out.rsp_valid === 1'b1 && in.rsp_ready !== 1'b1;
      held_rsp          = out.rsp;

      model.step_channel(in, out);
    endfunction

    // Valid while anything is pending, every transfer one of the pending
    // ones, and a presented transfer held until ready.
    function void compare_channel(longint cycle, sau_fab_in_t in, sau_fab_out_t out,
                                  sau_fab_out_t expected);
      if (in.rst_n !== 1'b1) begin
        compare_bit(cycle, "fab_rsp_valid_o", 1'b0, out.rsp_valid);
        return;
      end

      if (out.rsp_valid === 1'b1) begin
        if (model.match(out.rsp) >= 0) pass();
        else fail($sformatf("cycle %0d port fab_rsp_o: %s source %0d tag %0d status 0x%0h data 0x%016h is not pending; pending:%s",
                            cycle, out.rsp.kind == FAB_RSP ? "response" : "serving message",
                            out.rsp.source, out.rsp.tag, out.rsp.rsp.status, out.rsp.rsp.data,
                            model.pending_image()));
      end else if (out.rsp_valid === 1'b0) begin
        if (!expected.rsp_valid) pass();
        else fail($sformatf("cycle %0d port fab_rsp_valid_o: expected 1 seen 0 with %0d transfers pending:%s",
                            cycle, model.pending_count(), model.pending_image()));
      end else begin
        fail($sformatf("cycle %0d port fab_rsp_valid_o: unknown value %b", cycle, out.rsp_valid));
      end

      if (held_valid) begin
        if (out.rsp_valid === 1'b1 && out.rsp === held_rsp) begin
          pass();
        end else begin
          fail($sformatf("cycle %0d port fab_rsp_o: transfer presented without ready changed, was valid 1 source %0d tag %0d data 0x%016h, now valid %b source %0d tag %0d data 0x%016h",
                         cycle, held_rsp.source, held_rsp.tag, held_rsp.rsp.data, out.rsp_valid,
                         out.rsp.source, out.rsp.tag, out.rsp.rsp.data));
        end
      end
    endfunction

    // ========================================================================
    // Final report
    // ========================================================================
    function void report();
      string skipped = "";
      if (reported) return;
      reported = 1;
      for (int g = 0; g < GRP_COUNT; g++) begin
        if (!enabled[g]) skipped = {skipped, " ", group_name[g]};
      end
      $display("groups not compared:%s", (skipped == "") ? " none" : skipped);
      $display("model: %0d cycles, %0d atomics, %0d grants, %0d messages, %0d refusals, %0d discarded, %0d transfers, table peak %0d",
               model.cycle, model.atomics_done, model.grants, model.messages, model.refusals,
               model.discarded, model.transfers, model.peak_table);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed > 0 || passed == 0) begin
        $fatal(1, "test failed: %0d mismatches, %0d checks passed", failed, passed);
      end
    endfunction

  endclass

  // ==========================================================================
  // Source agent
  // ==========================================================================
  typedef struct {
    logic [7:0]  lock;
    logic [7:0]  ticket;
    longint      since;
    int unsigned hold;
    bit          by_take;
  } sau_hold_t;

  typedef struct {
    logic [7:0]  lock;
    logic [7:0]  ticket;
  } sau_grant_rec_t;

  // Program of one source. The fabric master takes its requests in turn, and
  // responses come back by tag in any order.
  class sau_fab_source;

    int unsigned            source;
    sau_fab_knobs           knobs;
    sau_fab_shared          shared;
    sau_fab_scoreboard      sb;
    mailbox #(sau_fab_item) directed = new();
    bit                     random_on;
    bit                     settle;

    // Requests
    sau_fab_item            pending;
    sau_fab_item            inflight [$];
    sau_fab_item            orphans [$];
    longint unsigned        orphan_answers;
    longint unsigned        accepted;
    longint unsigned        answered;
    longint unsigned        discarded;
    longint unsigned        killed_after_accept;
    longint unsigned        stale_messages;
    int unsigned            next_tag;

    // Lock program state
    sau_hold_t              held [$];
    sau_grant_rec_t         early [$];
    bit                     waiting;
    logic [7:0]             wait_lock;
    logic [7:0]             wait_ticket;
    longint                 wait_since;
    int unsigned            wait_patience;

    // Reset view and last known response data
    bit                     in_reset = 1;
    logic [63:0]            last_data = '0;
    bit                     irq_seen;

    function new(int unsigned source, sau_fab_shared shared, sau_fab_scoreboard sb);
      this.source = source;
      this.shared = shared;
      this.sb     = sb;
      knobs       = new();
      next_tag    = $urandom_range(NumTags - 1);
      if (source >= NumCores) begin
        knobs.weight_atomic = 60;
        knobs.weight_lock   = 20;
        knobs.weight_db     = 6;
      end
    endfunction

    // ========================================================================
    // Channel events
    // ========================================================================
    // spec: a request of a source in reset in its handshake cycle is dropped.
    function void taken(sau_fab_item item, longint cycle, bit source_reset);
      item.hs_cycle   = cycle;
      item.on_channel = 0;
      if (pending == item) pending = null;
      if (source_reset) begin
        item.discarded = 1;
        item.done      = 1;
        discarded++;
        return;
      end
      inflight.push_back(item);
      accepted++;
    endfunction

    function void response(sau_fab_rsp_t transfer, longint cycle);
      sau_fab_item item;
      int          index = -1;
      foreach (inflight[i]) begin
        if (inflight[i].tag == transfer.tag) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        foreach (orphans[i]) begin
          if (orphans[i].tag == transfer.tag) begin
            orphans.delete(i);
            orphan_answers++;
            return;
          end
        end
        sb.fail($sformatf("cycle %0d port fab_rsp_o: response to source %0d tag %0d with no such request outstanding",
                          cycle, source, transfer.tag));
        return;
      end
      item = inflight[index];
      inflight.delete(index);
      item.rsp       = transfer.rsp;
      item.rsp_cycle = cycle;
      item.done      = 1;
      answered++;
      sb.check(cycle - item.hs_cycle >= longint'(ChannelDelay),
               $sformatf("cycle %0d port fab_rsp_o: source %0d tag %0d answered %0d cycles after its handshake, expected at least %0d",
                         cycle, source, transfer.tag, cycle - item.hs_cycle, ChannelDelay));
      absorb(item, cycle);
    endfunction

    // spec: no message follows a take answered as granted.
    function void message(logic [7:0] lock, logic [7:0] ticket, longint cycle);
      sau_grant_rec_t grant;
      foreach (held[i]) begin
        if (held[i].lock == lock && held[i].ticket == ticket && held[i].by_take) begin
          sb.fail($sformatf("cycle %0d port fab_rsp_o: serving message to source %0d for lock %0d ticket %0d after a granted take",
                            cycle, source, lock, ticket));
          return;
        end
      end
      if (waiting && wait_lock == lock && wait_ticket == ticket) begin
        add_held(lock, ticket, cycle, 0);
        waiting = 0;
      end else if (take_outstanding(lock)) begin
        grant.lock   = lock;
        grant.ticket = ticket;
        early.push_back(grant);
      end else begin
        stale_messages++;
      end
    endfunction

    function bit take_outstanding(logic [7:0] lock);
      foreach (inflight[i]) if (inflight[i].req.op == OP_TAKE && inflight[i].lock() == lock) return 1;
      return 0;
    endfunction

    // Program state from a response
    function void absorb(sau_fab_item item, longint cycle);
      logic [7:0] lock = item.lock();
      if (!$isunknown(item.rsp.data)) last_data = item.rsp.data;
      case (item.req.op)
        OP_TAKE: begin
          if (item.rsp.status == ST_OK) begin
            if (item.rsp.data[TakeGrantedBit]) begin
              foreach (early[i]) begin
                if (early[i].lock == lock && early[i].ticket == item.rsp.data[7:0]) begin
                  sb.fail($sformatf("cycle %0d port fab_rsp_o: source %0d take of lock %0d granted, but a serving message for ticket %0d came first",
                                    cycle, source, lock, item.rsp.data[7:0]));
                end
              end
              add_held(lock, item.rsp.data[7:0], cycle, 1);
            end else begin
              waiting       = 1;
              wait_lock     = lock;
              wait_ticket   = item.rsp.data[7:0];
              wait_since    = cycle;
              wait_patience = $urandom_range(knobs.patience_max, knobs.patience_min);
              if ($urandom_range(99) < knobs.cancel_pct) wait_patience = wait_patience / 8;
              for (int i = early.size() - 1; i >= 0; i--) begin
                if (early[i].lock == lock && early[i].ticket == wait_ticket) begin
                  add_held(lock, wait_ticket, cycle, 0);
                  waiting = 0;
                  early.delete(i);
                end
              end
            end
          end
          for (int i = early.size() - 1; i >= 0; i--) if (early[i].lock == lock) early.delete(i);
        end
        OP_RELEASE: begin
          for (int i = held.size() - 1; i >= 0; i--) begin
            if (held[i].lock == lock) held.delete(i);
          end
        end
        // A refused cancel lost the race to a grant, whose message follows.
        OP_CANCEL: begin
          if (item.rsp.status == ST_OK && waiting && wait_lock == lock) waiting = 0;
        end
        default: ;
      endcase
    endfunction

    function void add_held(logic [7:0] lock, logic [7:0] ticket, longint cycle, bit by_take);
      sau_hold_t hold;
      hold.lock    = lock;
      hold.ticket  = ticket;
      hold.since   = cycle;
      hold.hold    = $urandom_range(knobs.hold_max, knobs.hold_min);
      hold.by_take = by_take;
      held.push_back(hold);
    endfunction

    // ========================================================================
    // Resets
    // ========================================================================
    // A request already on the channel cannot be withdrawn and stays pending.
    function void kill_all();
      if (pending != null && !pending.on_channel) begin
        pending.killed = 1;
        pending.done   = 1;
        pending        = null;
      end
      foreach (inflight[i]) begin
        inflight[i].killed = 1;
        inflight[i].done   = 1;
      end
      killed_after_accept += inflight.size();
      foreach (inflight[i]) orphans.push_back(inflight[i]);
      inflight.delete();
      held.delete();
      early.delete();
      waiting = 0;
    endfunction

    function void abandon();
      logic [7:0]   locks [$];
      sau_abandon_t entry;
      foreach (held[i]) locks.push_back(held[i].lock);
      if (waiting) locks.push_back(wait_lock);
      foreach (inflight[i]) if (inflight[i].is_lock()) locks.push_back(inflight[i].lock());
      if (pending != null && pending.is_lock()) locks.push_back(pending.lock());
      locks = locks.unique();
      foreach (locks[i]) begin
        entry.lock      = locks[i];
        entry.requester = source;
        shared.recovering[locks[i]] = 1;
        void'(shared.abandoned.try_put(entry));
      end
    endfunction

    // Reset view of the cycle just sampled
    function void reset_view(bit block_reset, bit source_reset);
      if (block_reset) begin
        kill_all();
        in_reset = 1;
      end else if (source_reset) begin
        if (!in_reset) begin
          abandon();
          kill_all();
        end
        in_reset = 1;
      end else begin
        in_reset = 0;
      end
    endfunction

    // ========================================================================
    // Next request
    // ========================================================================
    // A new request is prepared only when the source is out of reset in the
    // next cycle and its reset is not asserted then either.
    function void plan(longint next_cycle, bit next_active);
      sau_fab_item item;
      if (!next_active || in_reset || pending != null) return;
      if (directed.try_get(item) != 0) begin
        pending = item;
      end else if (settle && !lock_busy() && held.size() != 0) begin
        pending = lock_item(OP_RELEASE, held[0].lock);
      end else if (settle && !lock_busy() && waiting) begin
        pending = lock_item(OP_CANCEL, wait_lock);
      end else if (random_on && inflight.size() < knobs.max_inflight &&
                   $urandom_range(99) >= knobs.gap_pct) begin
        pending = make_random(next_cycle);
      end
      if (pending != null) begin
        pending.source      = source;
        pending.issue_cycle = next_cycle;
        if (!pending.fixed_tag) pending.tag = free_tag();
      end
    endfunction

    // Tags rotate so that every value is used, skipping outstanding ones
    function logic [5:0] free_tag();
      for (int i = 0; i < NumTags; i++) begin
        logic [5:0] tag = 6'((next_tag + i) % NumTags);
        bit         used = 0;
        foreach (inflight[j]) if (inflight[j].tag == tag) used = 1;
        if (!used) begin
          next_tag = (int'(tag) + 1) % NumTags;
          return tag;
        end
      end
      next_tag = (next_tag + 1) % NumTags;
      return 6'(next_tag);
    endfunction

    // ========================================================================
    // Random program
    // ========================================================================
    function sau_fab_item make_random(longint cycle);
      sau_fab_item item;
      int unsigned total = knobs.weight_atomic + knobs.weight_lock + knobs.weight_db +
                           knobs.weight_error + knobs.weight_time;
      int unsigned roll;
      if (total == 0) return null;
      roll = $urandom_range(total - 1);

      if (roll < knobs.weight_atomic) return make_atomic();
      roll -= knobs.weight_atomic;
      if (roll < knobs.weight_lock) begin
        item = make_lock(cycle);
        return (item != null) ? item : make_atomic();
      end
      roll -= knobs.weight_lock;
      if (roll < knobs.weight_db) return make_doorbell();
      roll -= knobs.weight_db;
      if (roll < knobs.weight_error) return make_error();
      item = new(OP_TIME_READ, 1'b0, 16'($urandom()));
      return item;
    endfunction

    function logic [63:0] random_data();
      case ($urandom_range(5))
        0:       return 64'($urandom_range(15));
        1:       return '1;
        2:       return {1'b1, 63'($urandom_range(3))};
        3:       return {{32{1'b0}}, $urandom()};
        4:       return {{32{1'b1}}, $urandom()};
        default: return {$urandom(), $urandom()};
      endcase
    endfunction

    function sau_fab_item make_atomic();
      sau_fab_item item;
      sau_op_e     op;
      logic        size64;
      logic [11:0] word;
      logic [15:0] addr;
      logic [63:0] cmp;

      op     = sau_op_e'($urandom_range(9));
      size64 = 1'($urandom_range(1));
      if ($urandom_range(99) < knobs.hot_pct) word = 12'(knobs.word_base + $urandom_range(knobs.hot_words - 1));
      else word = 12'($urandom());
      addr = size64 ? {1'b0, word, 3'b000} : {1'b0, word, 1'($urandom()), 2'b00};
      case ($urandom_range(3))
        0:       cmp = last_data;
        1:       cmp = {32'd0, last_data[31:0]};
        default: cmp = random_data();
      endcase
      item = new(op, size64, addr, random_data(), cmp);
      return item;
    endfunction

    function bit lock_busy();
      if (pending != null && pending.is_lock()) return 1;
      foreach (inflight[i]) if (inflight[i].is_lock()) return 1;
      return 0;
    endfunction

    function bit holds(logic [7:0] lock);
      foreach (held[i]) if (held[i].lock == lock) return 1;
      return 0;
    endfunction

    function int pick_lock();
      logic [7:0] lock;
      for (int attempt = 0; attempt < 4; attempt++) begin
        lock = 8'(knobs.lock_base + $urandom_range(knobs.lock_pool - 1));
        if (!shared.recovering[lock] && !holds(lock) && !(waiting && wait_lock == lock)) return int'(lock);
      end
      return -1;
    endfunction

    function sau_fab_item make_lock(longint cycle);
      int lock;
      if (lock_busy()) return null;

      // Release a lock held long enough
      foreach (held[i]) begin
        if (cycle - held[i].since >= longint'(held[i].hold)) return lock_item(OP_RELEASE, held[i].lock);
      end

      // Give up a long wait
      if (waiting && cycle - wait_since >= longint'(wait_patience)) return lock_item(OP_CANCEL, wait_lock);

      // Take, sometimes while already holding one lock
      if (!waiting && (held.size() == 0 || (held.size() == 1 && $urandom_range(9) == 0))) begin
        lock = pick_lock();
        if (lock >= 0) return lock_item(OP_TAKE, 8'(lock));
      end
      return null;
    endfunction

    function sau_fab_item lock_item(sau_op_e op, logic [7:0] lock);
      sau_fab_item item = new(op, $urandom_range(1) != 0, {8'd0, lock}, random_data(), random_data());
      return item;
    endfunction

    function logic [15:0] doorbell_addr(int unsigned core, int unsigned index);
      return {7'd0, 4'(core), 5'(index)};
    endfunction

    function bit claim_busy();
      if (pending != null && pending.req.op == OP_DB_CLAIM) return 1;
      foreach (inflight[i]) if (inflight[i].req.op == OP_DB_CLAIM) return 1;
      return 0;
    endfunction

    // Cores claim their own doorbells while their interrupt is high. The
    // other sources ring and arm the doorbells of the cores.
    function sau_fab_item make_doorbell();
      sau_fab_item item;
      int unsigned core;
      if (source < NumCores && irq_seen && !claim_busy()) begin
        item = new(OP_DB_CLAIM, 1'b0, doorbell_addr(source, 0));
        return item;
      end
      core = (source < NumCores && $urandom_range(1) == 1) ? source : $urandom_range(NumCores - 1);
      item = doorbell_for(core);
      if (source >= NumCores && item.req.op inside {OP_DB_CLAIM, OP_DB_ENABLE}) begin
        item.req.op   = OP_DB_RING;
        item.req.data = '0;
      end
      return item;
    endfunction

    function sau_fab_item doorbell_for(int unsigned core);
      sau_fab_item item;
      int unsigned index = $urandom_range(DoorbellCount - 1);
      logic [63:0] when;
      case ($urandom_range(9))
        0, 1, 2: item = new(OP_DB_RING, 1'b0, doorbell_addr(core, index));
        3, 4: begin
          when = shared.time_guess + 64'($urandom_range(300));
          if ($urandom_range(7) == 0) when = shared.time_guess - 64'($urandom_range(50));
          item = new(OP_DB_ARM, 1'b0, doorbell_addr(core, index), when);
        end
        5:       item = new(OP_DB_DISARM, 1'b0, doorbell_addr(core, index));
        6:       item = new(OP_DB_ENABLE, 1'b0, doorbell_addr(core, index),
                            $urandom_range(3) != 0 ? 64'hffff_ffff : {32'd0, $urandom()});
        7:       item = new(OP_DB_CLAIM, 1'b0, doorbell_addr(core, index));
        default: item = new(OP_TIME_READ, 1'b0, 16'($urandom()));
      endcase
      return item;
    endfunction

    // Requests that the specification refuses
    function sau_fab_item make_error();
      sau_fab_item item;
      int          lock;
      logic [4:0]  bad_ops [$] = '{5'h0a, 5'h0b, 5'h0c, 5'h0d, 5'h0e, 5'h0f,
                                   5'h13, 5'h14, 5'h15, 5'h16, 5'h17, 5'h1e, 5'h1f};
      case ($urandom_range(8))
        0: item = new(sau_op_e'(bad_ops[$urandom_range(bad_ops.size() - 1)]), $urandom_range(1) != 0,
                      16'($urandom()));
        1: item = new(sau_op_e'($urandom_range(9)), $urandom_range(1) != 0, {1'b1, 15'($urandom())});
        2: item = new(sau_op_e'($urandom_range(9)), 1'b1,
                      {1'b0, 12'($urandom()), 3'($urandom_range(7, 1))});
        3: item = new(sau_op_e'($urandom_range(9)), 1'b0,
                      {1'b0, 13'($urandom()), 2'($urandom_range(3, 1))});
        4: item = new(sau_op_e'($urandom_range(32'h12, 32'h10)), 1'b0,
                      {8'($urandom_range(255, 1)), 8'($urandom())});
        5: item = new(sau_op_e'($urandom_range(32'h1c, 32'h18)), 1'b0,
                      {7'($urandom_range(127, 1)), 9'($urandom())});
        6: begin
          lock = pick_lock();
          if (!lock_busy() && lock >= 0) item = lock_item(OP_RELEASE, 8'(lock));
        end
        7: begin
          if (!lock_busy() && !waiting) begin
            lock = pick_lock();
            if (lock >= 0) item = lock_item(OP_CANCEL, 8'(lock));
          end
        end
        default: begin
          if (!lock_busy() && held.size() > 0) item = lock_item(OP_TAKE, held[0].lock);
          else if (!lock_busy() && waiting) item = lock_item(OP_TAKE, wait_lock);
        end
      endcase
      if (item == null) item = new(sau_op_e'(5'h1f), 1'b0, 16'($urandom()));
      return item;
    endfunction

  endclass

  // ==========================================================================
  // Fabric master
  // ==========================================================================
  // One request at a time is presented on the channel and held until ready.
  // Injected requests bypass the source programs, for sources held in reset.
  class sau_fab_master;

    sau_fab_source           sources [NumSources];
    mailbox #(sau_fab_item)  injected = new();
    sau_fab_item             current;
    int unsigned             gap_pct = 10;
    bit                      hold_off;
    longint unsigned         handshakes;
    longint unsigned         stalled_cycles;

    logic                    drive_valid;
    sau_fab_req_t            drive_req;

    function new();
      drive_valid = 0;
      drive_req   = '0;
    endfunction

    function void observe(longint cycle, sau_fab_in_t in, sau_fab_out_t out,
                          logic [NumSources-1:0] source_reset);
      if (in.rst_n !== 1'b1) return;
      if (in.req_valid && current != null) begin
        if (out.req_ready === 1'b1) begin
          sources[current.source].taken(current, cycle, source_reset[current.source]);
          current = null;
          handshakes++;
        end else begin
          stalled_cycles++;
        end
      end
    endfunction

    // After a block reset the channel starts idle, and nothing is presented
    // in the first cycle with rst_ni high unless a test asks for it.
    function void plan(longint next_cycle, bit next_rst_n, bit cur_rst_n, bit present_in_first);
      sau_fab_item pick [$];

      if (!next_rst_n || (!cur_rst_n && !present_in_first)) begin
        if (current != null) begin
          current.killed     = 1;
          current.done       = 1;
          current.on_channel = 0;
          if (sources[current.source].pending == current) sources[current.source].pending = null;
          current = null;
        end
        drive_valid = 0;
        drive_req   = '0;
        return;
      end

      if (current == null && !hold_off) begin
        if (injected.try_get(current) != 0) begin
          current.issue_cycle = next_cycle;
        end else if ($urandom_range(99) >= gap_pct) begin
          foreach (sources[s]) begin
            if (sources[s].pending != null && !sources[s].pending.on_channel) pick.push_back(sources[s].pending);
          end
          if (pick.size() != 0) current = pick[$urandom_range(pick.size() - 1)];
        end
        if (current != null) current.on_channel = 1;
      end

      drive_valid = current != null;
      if (current != null) begin
        drive_req.source = SourceW'(current.source);
        drive_req.tag    = current.tag;
        drive_req.req    = current.req;
      end else begin
        drive_req = '0;
      end
    endfunction

  endclass

  // ==========================================================================
  // Response channel ready
  // ==========================================================================
  class sau_fab_ready_driver;

    int unsigned  stall_pct;
    int unsigned  stall_min = 1;
    int unsigned  stall_max = 100;
    bit           forced_low;
    int unsigned  stall_left;
    logic         drive_ready = 1'b1;
    longint unsigned stalls;

    function void plan();
      if (forced_low) begin
        drive_ready = 1'b0;
        return;
      end
      if (stall_left == 0 && stall_pct != 0 && $urandom_range(999) < stall_pct) begin
        stall_left = $urandom_range(stall_max, stall_min);
        stalls++;
      end
      drive_ready = stall_left == 0;
      if (stall_left > 0) stall_left--;
    endfunction

  endclass

  // ==========================================================================
  // L2 drain responder
  // ==========================================================================
  typedef enum int {
    L2_IDLE,
    L2_PENDING,
    L2_ACKED,
    L2_LATE
  } sau_l2_state_e;

  // Not reset with the block. A drain whose request falls without an
  // acknowledgment is abandoned, but a late acknowledgment may still follow
  // within QuietCycles - 1 cycles of the fall.
  class sau_fab_l2;

    int unsigned           min_delay = 0;
    int unsigned           max_delay = 12;
    int unsigned           late_pct  = 50;

    sau_fab_shared         shared;
    sau_l2_state_e         state [NumSources];
    longint                ack_cycle [NumSources];
    logic [NumSources-1:0] drive_ack;
    longint unsigned       late_acks;

    function new(sau_fab_shared shared);
      this.shared = shared;
      foreach (state[r]) state[r] = L2_IDLE;
      drive_ack = '0;
    endfunction

    function void observe_plan(longint cycle, sau_fab_in_t in, sau_fab_out_t out);
      sau_ack_rec_t record;
      for (int r = 0; r < NumSources; r++) begin
        bit request = out.drain_req[r] === 1'b1;

        if (request && in.drain_ack[r]) begin
          record.cycle     = cycle;
          record.requester = r;
          shared.acks.push_back(record);
        end

        case (state[r])
          L2_IDLE: begin
            if (request) begin
              ack_cycle[r] = cycle + 1 + longint'($urandom_range(max_delay, min_delay));
              state[r]     = L2_PENDING;
            end
          end
          L2_PENDING: begin
            if (!request) begin
              if ($urandom_range(99) < late_pct) begin
                ack_cycle[r] = cycle + longint'($urandom_range(QuietCycles - 1, 1));
                state[r]     = L2_LATE;
              end else begin
                state[r] = L2_IDLE;
              end
            end
          end
          L2_ACKED: state[r] = L2_IDLE;
          default: ;
        endcase

        drive_ack[r] = 1'b0;
        if ((state[r] == L2_PENDING || state[r] == L2_LATE) && ack_cycle[r] == cycle + 1) begin
          drive_ack[r] = 1'b1;
          if (state[r] == L2_LATE) late_acks++;
          state[r] = (state[r] == L2_PENDING) ? L2_ACKED : L2_IDLE;
        end
      end
    endfunction

  endclass

  // ==========================================================================
  // APB agent
  // ==========================================================================
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } sau_apb_phase_e;

  class sau_fab_apb;

    mailbox #(sau_apb_item) requests = new();
    sau_apb_item            current;
    sau_apb_phase_e         phase = APB_IDLE;
    bit                     random_on;
    int unsigned            random_pct = 5;
    longint unsigned        transfers;
    logic [3:0]             strobes;

    logic                   psel;
    logic                   penable;
    logic                   pwrite;
    logic [11:0]            paddr;
    logic [31:0]            pwdata;
    logic [3:0]             pstrb;
    logic [2:0]             pprot;

    function new();
      drive_idle();
    endfunction

    function void drive_idle();
      psel    = 0;
      penable = 0;
      pwrite  = 0;
      paddr   = '0;
      pwdata  = '0;
      pstrb   = '0;
      pprot   = '0;
    endfunction

    function void observe(longint cycle, sau_fab_in_t in, sau_fab_out_t out);
      case (phase)
        APB_SETUP: phase = APB_ACCESS;
        APB_ACCESS: begin
          if (out.pready === 1'b1) begin
            current.rdata     = out.prdata;
            current.slverr    = out.pslverr;
            current.end_cycle = cycle;
            current.done      = 1;
            current           = null;
            phase             = APB_IDLE;
            transfers++;
          end
        end
        default: ;
      endcase
    endfunction

    function void plan(bit next_rst_n);
      if (!next_rst_n) begin
        if (current != null) begin
          current.aborted = 1;
          current.done    = 1;
          current         = null;
        end
        phase = APB_IDLE;
        drive_idle();
        return;
      end

      if (phase == APB_IDLE) begin
        if (requests.try_get(current) == 0 && random_on && $urandom_range(99) < random_pct) begin
          current = random_item();
        end
        if (current != null) begin
          phase   = APB_SETUP;
          strobes = current.write && $urandom_range(7) == 0 ? 4'($urandom()) : 4'hf;
          pprot   = 3'($urandom());
        end
      end

      if (phase == APB_IDLE) begin
        drive_idle();
      end else begin
        psel    = 1;
        penable = phase == APB_ACCESS;
        pwrite  = current.write;
        paddr   = current.addr;
        pwdata  = current.wdata;
        pstrb   = current.write ? strobes : 4'h0;
      end
    endfunction

    function sau_apb_item random_item();
      sau_apb_item item;
      logic [11:0] read_map [$] = '{RegId, RegConfig, RegCtrl, RegCmdStatus, RegInspect0,
                                    RegInspect1, RegTimeLo, RegTimeHi, RegIrqStatus,
                                    RegWaitLimit, RegHoldLimit + 12'h4, RegEventLevel,
                                    RegEventLock, RegEventWait, RegClassEvent + 12'h8,
                                    RegReflagged, RegClassMap + 12'h14, 12'h0fc, 12'h02c};
      case ($urandom_range(8))
        0, 1, 2, 3: item = new(0, read_map[$urandom_range(read_map.size() - 1)]);
        4:          item = new(1, RegIrqStatus, 32'($urandom_range(3)));
        5:          item = new(1, RegCtrl, 32'($urandom_range(3)));
        6:          item = new(1, RegCmd, {15'd0, 1'b0, 8'($urandom()), 8'($urandom())});
        7:          item = new(1, read_map[$urandom_range(8, 0)], $urandom());
        default:    item = new(0, 12'($urandom()) & 12'hffc);
      endcase
      return item;
    endfunction

    function bit idle();
      return phase == APB_IDLE && requests.num() == 0;
    endfunction

  endclass

  // ==========================================================================
  // Frame pulses and resets
  // ==========================================================================
  class sau_fab_frame;

    int unsigned period;
    int unsigned jitter;
    longint      next_pulse = -1;
    logic        drive_pulse;

    function void plan(longint next_cycle);
      drive_pulse = 0;
      if (period != 0) begin
        if (next_pulse < 0) next_pulse = next_cycle + longint'(period);
        if (next_cycle >= next_pulse) begin
          drive_pulse = 1;
          next_pulse  = next_cycle + longint'(period) + longint'($urandom_range(jitter));
        end
      end
    endfunction

  endclass

  class sau_fab_resets;

    int unsigned           block_left;
    logic                  rst_n = 1'b1;
    longint                release_cycle = -1;

    int unsigned           source_left [NumSources];
    logic [NumSources-1:0] held = '0;
    logic [NumSources-1:0] req_rst_n = '1;
    int unsigned           random_rate;
    int unsigned           random_max_len = 6;
    longint unsigned       source_resets;

    function void block_reset(int unsigned cycles);
      block_left = cycles;
    endfunction

    function void source_reset(logic [NumSources-1:0] mask, int unsigned cycles);
      for (int r = 0; r < NumSources; r++) begin
        if (mask[r] && source_left[r] < cycles) source_left[r] = cycles;
      end
    endfunction

    // Decide both resets for the next cycle
    function void plan(longint next_cycle);
      logic prev_rst_n = rst_n;

      rst_n = block_left == 0;
      if (block_left > 0) block_left--;
      if (rst_n && !prev_rst_n) release_cycle = next_cycle;

      if (random_rate != 0 && $urandom_range(9999) < random_rate) begin
        logic [NumSources-1:0] mask = '0;
        int unsigned count = $urandom_range(3, 1);
        for (int i = 0; i < count; i++) mask[$urandom_range(NumSources - 1)] = 1'b1;
        source_reset(mask, $urandom_range(random_max_len, 1));
      end

      for (int r = 0; r < NumSources; r++) begin
        logic prev = req_rst_n[r];
        req_rst_n[r] = source_left[r] == 0 && !held[r];
        if (source_left[r] > 0) source_left[r]--;
        if (prev && !req_rst_n[r]) source_resets++;
      end
    endfunction

  endclass

  `include "sau_fab_coverage.svh"

  // ==========================================================================
  // Environment
  // ==========================================================================
  class sau_fab_env;

    sau_fab_shared       shared;
    sau_fab_scoreboard   sb;
    sau_fab_source       sources [NumSources];
    sau_fab_master       master;
    sau_fab_ready_driver ready;
    sau_fab_l2           l2;
    sau_fab_apb          apb;
    sau_fab_frame        frame;
    sau_fab_resets       resets;
    sau_fab_coverage     cov;

    longint              cycle;
    longint              max_cycles = 200000;
    int unsigned         initial_reset = 4;
    bit                  present_in_first;
    bit                  finished;
    event                cycle_done;
    longint unsigned     recoveries;
    bit                  trace;

    sau_fab_in_t         last_in;
    sau_fab_out_t        last_out;
    sau_fab_in_t         drive;

    function new();
      shared = new();
      sb     = new();
      master = new();
      ready  = new();
      l2     = new(shared);
      apb    = new();
      frame  = new();
      resets = new();
      cov    = new();
      for (int s = 0; s < NumSources; s++) begin
        sources[s]        = new(s, shared, sb);
        master.sources[s] = sources[s];
      end
      last_in = '0;
      void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
      trace = $test$plusargs("TRACE");
    endfunction

    // ========================================================================
    // Cycle loop, called by the top
    // ========================================================================
    // Drive values of cycle 0. The block reset starts asserted.
    function void start();
      resets.block_reset(initial_reset);
      plan(0);
    endfunction

    // Cycle c has been sampled at the falling edge: compare it, update the
    // agents and plan the drive values of cycle c + 1.
    task tick(sau_fab_in_t in, sau_fab_out_t out);
      sb.compare(cycle, in, out);
      observe(cycle, in, out);
      last_in  = in;
      last_out = out;
      plan(cycle + 1);
      -> cycle_done;

      if (cycle >= max_cycles) begin
        sb.fail($sformatf("cycle %0d watchdog: test still running after %0d cycles", cycle, max_cycles));
        finished = 1;
      end
      if (sb.stop_requested) begin
        $display("cycle %0d: stopping after %0d mismatches", cycle, sb.failed);
        finished = 1;
      end
      cycle++;
      shared.cycle = cycle;
    endtask

    // spec: a source is in reset in cycle c when its reset input was low in
    // c - 1, and every source is in reset in the first cycle after rst_ni.
    function void observe(longint cycle, sau_fab_in_t in, sau_fab_out_t out);
      logic [NumSources-1:0] source_reset;
      sau_msg_rec_t          record;

      for (int s = 0; s < NumSources; s++) begin
        source_reset[s] = cycle == 0 || last_in.rst_n !== 1'b1 || last_in.req_rst_n[s] !== 1'b1;
      end
      if (trace) print_trace(cycle, in, out, source_reset);

      master.observe(cycle, in, out, source_reset);
      cov.sample(cycle, in, out, source_reset);

      // Response channel
      if (in.rst_n === 1'b1 && out.rsp_valid === 1'b1) begin
        shared.rsp_valid.push_back(cycle);
        if (in.rsp_ready === 1'b1) begin
          if (out.rsp.kind == FAB_SERVING) begin
            record.cycle  = cycle;
            record.source = out.rsp.source;
            record.lock   = out.rsp.rsp.data[7:0];
            record.ticket = out.rsp.rsp.data[15:8];
            shared.messages.push_back(record);
            sources[out.rsp.source].message(record.lock, record.ticket, cycle);
          end else begin
            sources[out.rsp.source].response(out.rsp, cycle);
          end
        end
      end
      if (in.rst_n === 1'b1 && out.req_ready !== 1'b1) shared.ready_low.push_back(cycle);

      foreach (sources[s]) begin
        sources[s].reset_view(in.rst_n !== 1'b1, source_reset[s]);
        sources[s].irq_seen = s < NumCores && out.db_irq[s] === 1'b1;
      end
      apb.observe(cycle, in, out);
      l2.observe_plan(cycle, in, out);
      if (out.starve === 1'b1) shared.starve_high.push_back(cycle);

      // Stimulus time base
      if (in.rst_n !== 1'b1) shared.time_guess = '0;
      else if (in.frame_pulse) shared.time_guess = {shared.time_guess[63:23] + 41'd1, 23'd0};
      else shared.time_guess++;
    endfunction

    function void plan(longint next_cycle);
      resets.plan(next_cycle);
      if (!resets.rst_n) begin
        foreach (shared.recovering[l]) shared.recovering[l] = 0;
      end
      foreach (sources[s]) begin
        sources[s].plan(next_cycle, resets.rst_n && resets.req_rst_n[s] && last_in.req_rst_n[s] === 1'b1 &&
                                    last_in.rst_n === 1'b1);
      end
      master.plan(next_cycle, resets.rst_n, last_in.rst_n === 1'b1, present_in_first);
      ready.plan();
      apb.plan(resets.rst_n);
      frame.plan(next_cycle);

      drive.rst_n       = resets.rst_n;
      drive.req_rst_n   = resets.req_rst_n;
      drive.req_valid   = master.drive_valid;
      drive.req         = master.drive_req;
      drive.rsp_ready   = ready.drive_ready;
      drive.drain_ack   = l2.drive_ack;
      drive.frame_pulse = frame.drive_pulse;
      drive.psel        = apb.psel;
      drive.penable     = apb.penable;
      drive.pwrite      = apb.pwrite;
      drive.paddr       = apb.paddr;
      drive.pwdata      = apb.pwdata;
      drive.pstrb       = apb.pstrb;
    endfunction

    function void print_trace(longint cycle, sau_fab_in_t in, sau_fab_out_t out,
                              logic [NumSources-1:0] source_reset);
      if (!in.rst_n) $display("%0d: block reset", cycle);
      if (in.req_valid && out.req_ready === 1'b1) begin
        $display("%0d: take source %0d tag %0d op 0x%02h addr 0x%04h data 0x%016h%s", cycle,
                 in.req.source, in.req.tag, in.req.req.op, in.req.req.addr, in.req.req.data,
                 source_reset[in.req.source] ? " (discarded)" : "");
      end
      if (out.rsp_valid === 1'b1) begin
        $display("%0d: %s %s source %0d tag %0d status 0x%0h data 0x%016h", cycle,
                 in.rsp_ready ? "send" : "hold", out.rsp.kind == FAB_RSP ? "rsp" : "msg",
                 out.rsp.source, out.rsp.tag, out.rsp.rsp.status, out.rsp.rsp.data);
      end
      for (int r = 0; r < NumSources; r++) begin
        if (!in.req_rst_n[r]) $display("%0d: source %0d reset", cycle, r);
        if (in.drain_ack[r] || out.drain_req[r] === 1'b1) begin
          $display("%0d: drain %0d req %b ack %b", cycle, r, out.drain_req[r], in.drain_ack[r]);
        end
      end
      if (in.psel && in.penable && out.pready === 1'b1) begin
        $display("%0d: apb %s 0x%03h wdata 0x%08h rdata 0x%08h slverr %b", cycle,
                 in.pwrite ? "write" : "read", in.paddr, in.pwdata, out.prdata, out.pslverr);
      end
    endfunction

    function void finish();
      longint unsigned accepted = 0;
      longint unsigned answered = 0;
      longint unsigned dropped  = 0;
      foreach (sources[s]) begin
        accepted += sources[s].accepted;
        answered += sources[s].answered;
        dropped  += sources[s].discarded;
      end
      $display("cycle %0d: %0d requests accepted, %0d answered, %0d discarded, %0d channel stalls, %0d ready stalls, %0d APB transfers, %0d source resets, %0d late drain acks, %0d recoveries",
               cycle, accepted, answered, dropped, master.stalled_cycles, ready.stalls, apb.transfers,
               resets.source_resets, l2.late_acks, recoveries);
      cov.report();
      sb.report();
    endfunction

    // ========================================================================
    // Supervisor
    // ========================================================================
    // Locks that a reset source may still own are inspected over APB and
    // force-advanced while that source is still their owner.
    task supervisor();
      sau_abandon_t entry;
      sau_apb_item  item;
      logic [31:0]  inspect;
      forever begin
        shared.abandoned.get(entry);
        wait_cycles(8);
        if (!shared.recovering[entry.lock]) continue;

        item = new(1, RegCmd, {16'd0, 8'd0, entry.lock});
        apb_transfer(item);
        if (item.aborted) continue;
        item = new(0, RegInspect0);
        apb_transfer(item);
        if (item.aborted) continue;
        inspect = item.rdata;

        if ((inspect[1:0] == LOCK_HELD || inspect[1:0] == LOCK_RELEASING) &&
            inspect[12:8] == 5'(entry.requester)) begin
          item = new(1, RegCmd, {15'd0, 1'b1, inspect[31:24], entry.lock});
          apb_transfer(item);
          recoveries++;
        end
        shared.recovering[entry.lock] = 0;
      end
    endtask

    // ========================================================================
    // Helpers for tests
    // ========================================================================
    task wait_cycles(int unsigned count);
      repeat (count) @(cycle_done);
    endtask

    task send(int unsigned source, sau_fab_item item);
      sources[source].directed.put(item);
    endtask

    task wait_item(sau_fab_item item, int unsigned limit = 5000);
      int unsigned waited = 0;
      while (!item.done && waited < limit) begin
        @(cycle_done);
        waited++;
      end
      if (!item.done) begin
        sb.fail($sformatf("cycle %0d: no response after %0d cycles to %s", cycle, limit, item.image()));
      end
    endtask

    task request(int unsigned source, sau_fab_item item, int unsigned limit = 5000);
      send(source, item);
      wait_item(item, limit);
    endtask

    task apb_transfer(sau_apb_item item, int unsigned limit = 5000);
      int unsigned waited = 0;
      apb.requests.put(item);
      while (!item.done && waited < limit) begin
        @(cycle_done);
        waited++;
      end
      if (!item.done) sb.fail($sformatf("cycle %0d APB: no pready after %0d cycles at 0x%03h",
                                        cycle, limit, item.addr));
    endtask

    task apb_write(logic [11:0] addr, logic [31:0] data);
      sau_apb_item item = new(1, addr, data);
      apb_transfer(item);
    endtask

    function void set_random(bit on);
      foreach (sources[s]) sources[s].random_on = on;
    endfunction

    function bit sources_idle();
      foreach (sources[s]) begin
        if (sources[s].pending != null || sources[s].inflight.size() != 0) return 0;
        if (sources[s].held.size() != 0 || sources[s].waiting) return 0;
        if (sources[s].directed.num() != 0) return 0;
      end
      return master.current == null && master.injected.num() == 0;
    endfunction

    // Stop the random programs, release every lock, give up every wait and
    // let every outstanding request finish
    task quiesce(int unsigned limit = 20000);
      int unsigned waited = 0;
      set_random(0);
      apb.random_on = 0;
      foreach (sources[s]) sources[s].settle = 1;
      while (!(sources_idle() && apb.idle()) && waited < limit) begin
        @(cycle_done);
        waited++;
      end
      foreach (sources[s]) sources[s].settle = 0;
      sb.check(sources_idle() && apb.idle(),
               $sformatf("cycle %0d quiesce: requests still outstanding after %0d cycles", cycle, limit));
      wait_cycles(20);
    endtask

    function int find_message(int unsigned source, logic [7:0] lock, logic [7:0] ticket,
                              longint from_cycle);
      foreach (shared.messages[i]) begin
        if (shared.messages[i].cycle >= from_cycle && shared.messages[i].source == source &&
            shared.messages[i].lock == lock && shared.messages[i].ticket == ticket) return i;
      end
      return -1;
    endfunction

    function int count_messages(int unsigned source, logic [7:0] lock, longint from_cycle);
      int count = 0;
      foreach (shared.messages[i]) begin
        if (shared.messages[i].cycle >= from_cycle && shared.messages[i].source == source &&
            shared.messages[i].lock == lock) count++;
      end
      return count;
    endfunction

    function int find_ack(int unsigned requester, longint from_cycle);
      foreach (shared.acks[i]) begin
        if (shared.acks[i].cycle >= from_cycle && shared.acks[i].requester == requester) return i;
      end
      return -1;
    endfunction

  endclass

  // ==========================================================================
  // Base test
  // ==========================================================================
  class sau_fab_test;

    sau_fab_env env;

    function new(sau_fab_env env);
      this.env = env;
    endfunction

    virtual task body();
    endtask

    // Limits start high enough that no directed test starves
    task run();
      env.wait_cycles(env.initial_reset + 2);
      for (int c = 0; c < 4; c++) begin
        env.apb_write(RegWaitLimit + 12'(4 * c), 32'd1_000_000);
        env.apb_write(RegHoldLimit + 12'(4 * c), 32'd1_000_000);
      end
      body();
    endtask

    function void check(bit condition, string text);
      env.sb.check(condition, text);
    endfunction

    // Request builders
    function sau_fab_item mem(sau_op_e op, bit size64, logic [11:0] word, bit upper,
                              logic [63:0] data, logic [63:0] cmp = '0);
      sau_fab_item item = new(op, size64, size64 ? {1'b0, word, 3'b000} : {1'b0, word, upper, 2'b00},
                              data, cmp);
      return item;
    endfunction

    function sau_fab_item lock_op(sau_op_e op, logic [7:0] lock);
      sau_fab_item item = new(op, 1'b0, {8'd0, lock});
      return item;
    endfunction

    function sau_fab_item with_tag(sau_fab_item item, int unsigned source, logic [5:0] tag);
      item.source    = source;
      item.tag       = tag;
      item.fixed_tag = 1;
      return item;
    endfunction

    function void check_ok(sau_fab_item item, string what);
      check(item.done && !item.killed && !item.discarded && item.rsp.status == ST_OK,
            $sformatf("cycle %0d %s: %s expected status ST_OK, seen done %0b killed %0b status 0x%0h",
                      env.cycle, item.image(), what, item.done, item.killed, item.rsp.status));
    endfunction

    // Response sent in the first cycle in which it is pending, which with
    // ready high is the handshake cycle plus 7
    function void check_prompt(sau_fab_item item, string what);
      check_ok(item, what);
      check(item.rsp_cycle - item.hs_cycle == longint'(ChannelDelay),
            $sformatf("cycle %0d %s: %s expected on the channel %0d cycles after handshake %0d, seen %0d",
                      item.rsp_cycle, item.image(), what, ChannelDelay, item.hs_cycle,
                      item.rsp_cycle - item.hs_cycle));
    endfunction

    task wait_ack(int unsigned requester, longint from_cycle, output longint ack_cycle,
                  input int unsigned limit = 500);
      int index = -1;
      for (int unsigned waited = 0; waited < limit && index < 0; waited++) begin
        env.wait_cycles(1);
        index = env.find_ack(requester, from_cycle);
      end
      ack_cycle = (index >= 0) ? env.shared.acks[index].cycle : -1;
      check(index >= 0, $sformatf("cycle %0d port drain_req_o[%0d]: no acknowledgment taken after cycle %0d",
                                  env.cycle, requester, from_cycle));
    endtask

    task wait_message(int unsigned source, logic [7:0] lock, logic [7:0] ticket, longint from_cycle,
                      output longint at_cycle, input int unsigned limit = 2000);
      int index = -1;
      for (int unsigned waited = 0; waited < limit && index < 0; waited++) begin
        env.wait_cycles(1);
        index = env.find_message(source, lock, ticket, from_cycle);
      end
      at_cycle = (index >= 0) ? env.shared.messages[index].cycle : -1;
      check(index >= 0, $sformatf("cycle %0d port fab_rsp_o: no serving message to source %0d for lock %0d ticket %0d after cycle %0d",
                                  env.cycle, source, lock, ticket, from_cycle));
    endtask

    task wait_all(sau_fab_item items [$], int unsigned limit = 5000);
      foreach (items[i]) env.wait_item(items[i], limit);
    endtask

    function bit ready_low_in(longint cycle);
      foreach (env.shared.ready_low[i]) if (env.shared.ready_low[i] == cycle) return 1;
      return 0;
    endfunction

    function longint first_valid_after(longint cycle);
      foreach (env.shared.rsp_valid[i]) if (env.shared.rsp_valid[i] > cycle) return env.shared.rsp_valid[i];
      return -1;
    endfunction

    function longint unsigned accepted_total();
      longint unsigned total = 0;
      foreach (env.sources[s]) total += env.sources[s].accepted;
      return total;
    endfunction

    task program_registers();
      env.apb_write(RegCtrl, 32'h3);
      for (int c = 0; c < 4; c++) begin
        env.apb_write(RegWaitLimit + 12'(4 * c), $urandom_range(900, 150));
        env.apb_write(RegHoldLimit + 12'(4 * c), $urandom_range(900, 150));
      end
      for (int i = 0; i < 16; i++) env.apb_write(RegClassMap + 12'(4 * i), $urandom());
    endtask

    // Write memory words once. The memory has no reset.
    task fill_words(int unsigned first, int unsigned count);
      sau_fab_item items [$];
      for (int w = first; w < first + count; w++) begin
        sau_fab_item item = mem(OP_SWAP, 1'b1, 12'(w), 1'b0, {$urandom(), $urandom()});
        env.send(w % NumSources, item);
        items.push_back(item);
      end
      wait_all(items, 20000);
    endtask

    task enable_doorbells();
      sau_fab_item items [$];
      for (int k = 0; k < NumCores; k++) begin
        sau_fab_item item = new(OP_DB_ENABLE, 1'b0, {7'd0, 4'(k), 5'd0}, 64'hffff_ffff);
        env.send(k, item);
        items.push_back(item);
      end
      wait_all(items);
    endtask

    task check_balanced();
      foreach (env.sources[s]) begin
        check(env.sources[s].accepted == env.sources[s].answered + env.sources[s].killed_after_accept,
              $sformatf("cycle %0d source %0d: %0d requests accepted, %0d answered, %0d killed",
                        env.cycle, s, env.sources[s].accepted, env.sources[s].answered,
                        env.sources[s].killed_after_accept));
      end
    endtask

    // Random traffic on every source for a number of cycles
    task random_phase(int unsigned cycles);
      env.set_random(1);
      env.wait_cycles(cycles);
      env.quiesce();
    endtask

  endclass

  // ==========================================================================
  // fab_smoke
  // ==========================================================================
  class test_fab_smoke extends sau_fab_test;

    function new(sau_fab_env env);
      super.new(env);
    endfunction

    task body();
      sau_fab_item first;
      sau_fab_item second;
      sau_fab_item take;
      sau_fab_item wait_take;
      sau_fab_item rel;
      sau_fab_item stalled;
      longint      ack_cycle;
      longint      msg_cycle;
      longint      open_cycle;
      logic [63:0] value = 64'h0123_4567_89ab_cdef;

      env.master.gap_pct = 0;

      // Uncontended atomic
      first = mem(OP_SWAP, 1'b1, 12'h010, 1'b0, value);
      env.request(3, first);
      check_prompt(first, "swap");
      check(first_valid_after(first.hs_cycle) == first.hs_cycle + ChannelDelay,
            $sformatf("cycle %0d port fab_rsp_valid_o: first valid after handshake %0d in %0d, expected %0d",
                      env.cycle, first.hs_cycle, first_valid_after(first.hs_cycle),
                      first.hs_cycle + ChannelDelay));
      second = mem(OP_FETCH_ADD, 1'b1, 12'h010, 1'b0, 64'd5);
      env.request(3, second);
      check_prompt(second, "fetch-add");
      check(second.rsp.data === value,
            $sformatf("cycle %0d %s: expected old value 0x%016h seen 0x%016h", second.rsp_cycle,
                      second.image(), value, second.rsp.data));

      // Uncontended take, granted at once
      take = lock_op(OP_TAKE, 8'd9);
      env.request(5, take);
      check_prompt(take, "take");
      check(take.rsp.data[TakeGrantedBit] === 1'b1 && take.rsp.data[7:0] == 8'd0,
            $sformatf("cycle %0d %s: expected granted ticket 0, seen data 0x%0h", take.rsp_cycle,
                      take.image(), take.rsp.data));

      // Hand-off by message, 4 cycles after the drain acknowledgment
      wait_take = lock_op(OP_TAKE, 8'd9);
      env.request(6, wait_take);
      check_prompt(wait_take, "waiting take");
      check(wait_take.rsp.data[TakeGrantedBit] === 1'b0 && wait_take.rsp.data[7:0] == 8'd1,
            $sformatf("cycle %0d %s: expected waiting ticket 1, seen data 0x%0h", wait_take.rsp_cycle,
                      wait_take.image(), wait_take.rsp.data));
      rel = lock_op(OP_RELEASE, 8'd9);
      env.request(5, rel);
      check_prompt(rel, "release");
      wait_ack(5, rel.hs_cycle, ack_cycle);
      wait_message(6, 8'd9, 8'd1, ack_cycle, msg_cycle);
      check(msg_cycle == ack_cycle + 4,
            $sformatf("cycle %0d port fab_rsp_o: serving message for lock 9 expected in cycle %0d (acknowledgment %0d + 4), seen %0d",
                      env.cycle, ack_cycle + 4, ack_cycle, msg_cycle));
      check(env.count_messages(6, 8'd9, 0) == 1,
            $sformatf("cycle %0d port fab_rsp_o: %0d serving messages to source 6, expected 1",
                      env.cycle, env.count_messages(6, 8'd9, 0)));

      // Release to a free lock sends nothing
      rel = lock_op(OP_RELEASE, 8'd9);
      env.request(6, rel);
      check_prompt(rel, "release");
      wait_ack(6, rel.hs_cycle, ack_cycle);
      env.wait_cycles(30);
      check(env.shared.messages.size() == 1,
            $sformatf("cycle %0d port fab_rsp_o: serving message after the lock became free", env.cycle));

      // Response held on the channel until ready returns
      env.ready.forced_low = 1;
      env.wait_cycles(2);
      stalled = mem(OP_FETCH_ADD, 1'b1, 12'h010, 1'b0, 64'd1);
      env.send(8, stalled);
      env.wait_cycles(40);
      check(stalled.hs_cycle >= 0 && !stalled.done,
            $sformatf("cycle %0d %s: expected taken and unanswered under a stall", env.cycle, stalled.image()));
      env.ready.forced_low = 0;
      open_cycle = env.cycle + 1;
      env.wait_item(stalled);
      check_ok(stalled, "fetch-add under a stall");
      check(stalled.rsp_cycle == open_cycle && stalled.rsp.data === value + 64'd5,
            $sformatf("cycle %0d %s: expected taken in %0d with data 0x%016h, seen cycle %0d data 0x%016h",
                      env.cycle, stalled.image(), open_cycle, value + 64'd5, stalled.rsp_cycle,
                      stalled.rsp.data));
      env.wait_cycles(20);
    endtask

  endclass

  // ==========================================================================
  // fab_order
  // ==========================================================================
  class test_fab_order extends sau_fab_test;

    function new(sau_fab_env env);
      super.new(env);
    endfunction

    task body();
      sau_fab_item items [NumSources][$];
      sau_fab_item all [$];
      sau_fab_item burst [$];
      sau_fab_item first;
      sau_fab_item second;
      sau_fab_item third;
      sau_fab_item take;
      sau_fab_item late;
      sau_fab_item setup [$];
      bit          seen [int];
      longint      start;

      env.ready.stall_pct = 40;
      env.ready.stall_max = 20;
      env.master.gap_pct  = 0;

      // Zeroed words
      for (int w = 0; w < 4; w++) begin
        sau_fab_item item = mem(OP_SWAP, 1'b1, 12'h020 + 12'(w), 1'b0, 64'd0);
        env.send(0, item);
        all.push_back(item);
      end
      wait_all(all);
      all.delete();

      // Eight sources add one to a word six times each
      for (int s = 0; s < 8; s++) begin
        for (int i = 0; i < 6; i++) begin
          sau_fab_item item = mem(OP_FETCH_ADD, 1'b1, 12'h020, 1'b0, 64'd1);
          items[s].push_back(item);
          all.push_back(item);
          env.send(s, item);
        end
      end
      wait_all(all);
      for (int s = 0; s < 8; s++) begin
        for (int i = 0; i < 6; i++) begin
          int value = int'(items[s][i].rsp.data);
          check_ok(items[s][i], "fetch-add");
          if (i > 0) begin
            check(items[s][i].rsp.data > items[s][i-1].rsp.data,
                  $sformatf("cycle %0d source %0d: fetch-add %0d returned %0d after %0d, expected program order",
                            env.cycle, s, i, items[s][i].rsp.data, items[s][i-1].rsp.data));
          end
          check(value < 48 && !seen.exists(value),
                $sformatf("cycle %0d source %0d: fetch-add returned %0d twice or out of range", env.cycle, s, value));
          seen[value] = 1;
        end
      end

      // One source with more requests than its port queue holds
      for (int i = 0; i < 8; i++) begin
        sau_fab_item item = mem(OP_FETCH_ADD, 1'b1, 12'h021, 1'b0, 64'd1);
        burst.push_back(item);
        env.send(9, item);
      end
      wait_all(burst);
      foreach (burst[i]) begin
        check(burst[i].rsp.data == 64'(i),
              $sformatf("cycle %0d source 9: fetch-add %0d returned %0d, expected %0d",
                        env.cycle, i, burst[i].rsp.data, i));
        if (i > 0) check(burst[i].hs_cycle > burst[i-1].hs_cycle, "source 9 handshakes out of order");
      end

      // Program order across addresses of one source
      first  = mem(OP_SWAP, 1'b1, 12'h022, 1'b0, 64'h55);
      second = mem(OP_FETCH_OR, 1'b1, 12'h023, 1'b0, 64'h3);
      third  = mem(OP_FETCH_ADD, 1'b1, 12'h022, 1'b0, 64'h0);
      env.send(10, first);
      env.send(10, second);
      env.send(10, third);
      env.wait_item(third);
      check(third.rsp.data == 64'h55 && second.rsp.data == 64'h0,
            $sformatf("cycle %0d source 10: expected 0x55 and 0x0, seen 0x%0h and 0x%0h",
                      env.cycle, third.rsp.data, second.rsp.data));

      // Out-of-order completion: a take waits for its bank, busy with a skip
      // chain, while a later atomic of another source answers first.
      env.ready.stall_pct = 0;
      env.l2.min_delay    = 10;
      env.l2.max_delay    = 10;
      env.wait_cycles(120);
      take = lock_op(OP_TAKE, 8'd4);
      env.request(11, take);
      for (int s = 12; s < 17; s++) begin
        sau_fab_item item = lock_op(OP_TAKE, 8'd4);
        env.request(s, item);
        setup.push_back(item);
      end
      for (int s = 12; s < 17; s++) begin
        sau_fab_item item = lock_op(OP_CANCEL, 8'd4);
        env.request(s, item);
        check_ok(item, "cancel");
      end
      first = lock_op(OP_RELEASE, 8'd4);
      env.request(11, first);
      start = env.cycle;
      while (env.last_out.drain_req[11] !== 1'b1 && env.cycle < start + 100) env.wait_cycles(1);
      env.wait_cycles(8);
      take = lock_op(OP_TAKE, 8'd4);
      late = mem(OP_FETCH_ADD, 1'b1, 12'h023, 1'b0, 64'd1);
      void'(with_tag(take, 17, 6'd1));
      void'(with_tag(late, 18, 6'd2));
      env.master.injected.put(take);
      env.master.injected.put(late);
      env.wait_item(take);
      env.wait_item(late);
      check_ok(take, "take behind a skip chain");
      check(take.hs_cycle < late.hs_cycle && take.rsp_cycle > late.rsp_cycle,
            $sformatf("cycle %0d: take taken in %0d answered in %0d, atomic taken in %0d answered in %0d, expected the atomic first",
                      env.cycle, take.hs_cycle, take.rsp_cycle, late.hs_cycle, late.rsp_cycle));
      check(take.rsp.data[TakeGrantedBit] === 1'b1 && take.rsp.data[7:0] == 8'd6,
            $sformatf("cycle %0d %s: expected granted ticket 6 after five skips, seen 0x%0h",
                      env.cycle, take.image(), take.rsp.data));
      check(env.shared.messages.size() == 0,
            $sformatf("cycle %0d port fab_rsp_o: %0d serving messages for skips and a free lock",
                      env.cycle, env.shared.messages.size()));
      env.wait_cycles(20);
    endtask

  endclass

  // ==========================================================================
  // fab_full
  // ==========================================================================
  class test_fab_full extends sau_fab_test;

    function new(sau_fab_env env);
      super.new(env);
    endfunction

    task body();
      sau_fab_item     all [$];
      longint unsigned base;
      longint          open_cycle;
      longint          full_cycle;
      int unsigned     waited;

      env.master.gap_pct = 0;
      fill_words(12'h100, 80);

      for (int round = 0; round < 2; round++) begin
        // Stalled channel fills the table
        env.ready.forced_low = 1;
        env.wait_cycles(2);
        base = accepted_total();
        all.delete();
        for (int s = 0; s < 10; s++) begin
          for (int i = 0; i < 7; i++) begin
            sau_fab_item item = mem(sau_op_e'($urandom_range(9)), 1'b1, 12'h100 + 12'(8 * s + i), 1'b0,
                                    {$urandom(), $urandom()});
            all.push_back(item);
            env.send(round == 0 ? s : 2 * s + 1, item);
          end
        end
        waited = 0;
        while (accepted_total() - base < TableSize && waited < 1000) begin
          env.wait_cycles(1);
          waited++;
        end
        full_cycle = env.cycle;
        env.wait_cycles(40);
        check(accepted_total() - base == TableSize,
              $sformatf("cycle %0d: %0d requests taken with the channel stalled, expected %0d",
                        env.cycle, accepted_total() - base, TableSize));
        for (longint c = full_cycle + 1; c < env.cycle; c++) begin
          check(ready_low_in(c), $sformatf("cycle %0d port fab_req_ready_o: expected low with the table full", c));
        end

        // Recovery: the first response frees its entry at the end of its cycle
        env.ready.forced_low = 0;
        open_cycle = env.cycle + 1;
        env.wait_cycles(4);
        check(ready_low_in(open_cycle) && !ready_low_in(open_cycle + 1),
              $sformatf("cycle %0d port fab_req_ready_o: expected low in %0d and high in %0d after the first response",
                        env.cycle, open_cycle, open_cycle + 1));
        wait_all(all);
        foreach (all[i]) check_ok(all[i], "request after a full table");
      end

      // Full table under random stalls
      env.ready.stall_pct = 60;
      env.ready.stall_max = 100;
      foreach (env.sources[s]) env.sources[s].knobs.max_inflight = 8;
      random_phase(4000);
      check_balanced();
    endtask

  endclass

  // ==========================================================================
  // fab_backpressure
  // ==========================================================================
  class test_fab_backpressure extends sau_fab_test;

    function new(sau_fab_env env);
      super.new(env);
    endfunction

    task body();
      longint      ack_cycle;
      longint      stall_start;
      longint      first_msg [4];
      longint      second_msg [4];
      int unsigned cycles = 6000;

      void'($value$plusargs("CYCLES=%d", cycles));
      fill_words(0, 64);

      // Random traffic with stalls of 1 to 100 cycles
      env.ready.stall_pct = 30;
      env.ready.stall_min = 1;
      env.ready.stall_max = 100;
      foreach (env.sources[s]) begin
        env.sources[s].knobs.word_base = 0;
        env.sources[s].knobs.hot_words = 64;
        env.sources[s].knobs.hot_pct   = 100;
        env.sources[s].knobs.lock_pool = 8;
      end
      env.l2.max_delay = 4;
      random_phase(cycles);
      check_balanced();
      env.ready.stall_pct = 0;
      env.wait_cycles(50);

      // Hand-offs on all four banks under a long stall
      env.shared.clear_logs();
      for (int b = 0; b < 4; b++) begin
        sau_fab_item take = lock_op(OP_TAKE, 8'(40 + b));
        env.request(b, take);
        check(take.rsp.data[TakeGrantedBit] === 1'b1, $sformatf("cycle %0d: holder take of lock %0d not granted", env.cycle, 40 + b));
      end
      for (int b = 0; b < 4; b++) begin
        sau_fab_item take = lock_op(OP_TAKE, 8'(40 + b));
        env.request(4 + b, take);
        take = lock_op(OP_TAKE, 8'(40 + b));
        env.request(8 + b, take);
        check(take.rsp.data[7:0] == 8'd2, $sformatf("cycle %0d: second waiter of lock %0d got ticket %0d", env.cycle, 40 + b, take.rsp.data[7:0]));
      end

      env.ready.forced_low = 1;
      env.wait_cycles(2);
      stall_start = env.cycle;
      for (int b = 0; b < 4; b++) env.send(b, lock_op(OP_RELEASE, 8'(40 + b)));
      for (int b = 0; b < 4; b++) wait_ack(b, stall_start, ack_cycle);
      env.wait_cycles(20);

      // The new owners release before their messages can leave
      for (int b = 0; b < 4; b++) env.send(4 + b, lock_op(OP_RELEASE, 8'(40 + b)));
      for (int b = 0; b < 4; b++) wait_ack(4 + b, stall_start, ack_cycle);
      env.wait_cycles(300);
      check(env.shared.messages.size() == 0,
            $sformatf("cycle %0d port fab_rsp_o: %0d transfers sent with ready low", env.cycle,
                      env.shared.messages.size()));
      env.ready.forced_low = 0;

      for (int b = 0; b < 4; b++) begin
        wait_message(4 + b, 8'(40 + b), 8'd1, stall_start, first_msg[b]);
        wait_message(8 + b, 8'(40 + b), 8'd2, stall_start, second_msg[b]);
        check(second_msg[b] >= first_msg[b] + 4,
              $sformatf("cycle %0d port fab_rsp_o: lock %0d second message in %0d, first in %0d, expected at least 4 cycles apart",
                        env.cycle, 40 + b, second_msg[b], first_msg[b]));
      end
      for (int b = 0; b < 4; b++) env.send(8 + b, lock_op(OP_RELEASE, 8'(40 + b)));
      env.wait_cycles(100);
      for (int b = 0; b < 4; b++) begin
        check(env.count_messages(4 + b, 8'(40 + b), stall_start) == 1 &&
              env.count_messages(8 + b, 8'(40 + b), stall_start) == 1,
              $sformatf("cycle %0d port fab_rsp_o: lock %0d expected one message per waiter", env.cycle, 40 + b));
      end
      check(env.shared.messages.size() == 8,
            $sformatf("cycle %0d port fab_rsp_o: %0d serving messages, expected 8", env.cycle,
                      env.shared.messages.size()));

      // Long stalls in random traffic
      env.ready.stall_pct = 4;
      env.ready.stall_min = 300;
      env.ready.stall_max = 1500;
      random_phase(cycles);
      check_balanced();
    endtask

  endclass

  // ==========================================================================
  // fab_reset
  // ==========================================================================
  class test_fab_reset extends sau_fab_test;

    function new(sau_fab_env env);
      super.new(env);
    endfunction

    task body();
      sau_fab_item items [$];
      sau_fab_item junk [$];
      sau_fab_item take;
      sau_fab_item last_in_reset;
      sau_fab_item first_after;
      sau_fab_item at_release;
      longint unsigned answered;
      longint      ack_cycle;
      longint      msg_cycle;
      longint      mark;
      longint unsigned discarded;

      env.master.gap_pct = 0;
      fill_words(0, 64);
      fork
        env.supervisor();
      join_none

      // Requests outstanding at a source reset are dropped
      env.ready.forced_low = 1;
      env.wait_cycles(2);
      answered = env.sources[5].answered;
      for (int i = 0; i < 6; i++) begin
        sau_fab_item item = mem(OP_FETCH_ADD, 1'b1, 12'(i), 1'b0, 64'd1);
        items.push_back(item);
        env.send(5, item);
      end
      env.wait_cycles(30);
      env.resets.source_reset(32'h20, 3);
      env.wait_cycles(8);
      env.ready.forced_low = 0;
      env.wait_cycles(40);
      foreach (items[i]) begin
        check(items[i].killed && env.sources[5].answered == answered,
              $sformatf("cycle %0d source 5: request %0d answered after its source reset", env.cycle, i));
      end

      // A serving message pending for a source in reset is still sent
      take = lock_op(OP_TAKE, 8'd30);
      env.request(7, take);
      take = lock_op(OP_TAKE, 8'd30);
      env.request(6, take);
      env.ready.forced_low = 1;
      env.wait_cycles(2);
      mark = env.cycle;
      env.send(7, lock_op(OP_RELEASE, 8'd30));
      wait_ack(7, mark, ack_cycle);
      env.wait_cycles(10);
      env.resets.source_reset(32'h40, 2);
      env.wait_cycles(10);
      env.ready.forced_low = 0;
      wait_message(6, 8'd30, 8'd1, mark, msg_cycle);
      env.wait_cycles(100);

      // A source held in reset while its requests keep arriving
      env.resets.held[9] = 1'b1;
      env.wait_cycles(4);
      discarded = env.sources[9].discarded;
      for (int i = 0; i < 100; i++) begin
        sau_fab_item item = mem(OP_FETCH_ADD, 1'b1, 12'(i % 64), 1'b0, 64'd1);
        void'(with_tag(item, 9, 6'(i)));
        junk.push_back(item);
        env.master.injected.put(item);
      end
      wait_all(junk);
      foreach (junk[i]) begin
        check(junk[i].discarded, $sformatf("cycle %0d source 9: request %0d not discarded in reset", env.cycle, i));
        if (i > 0) begin
          check(junk[i].hs_cycle == junk[i-1].hs_cycle + 1,
                $sformatf("cycle %0d port fab_req_ready_o: request %0d of a source in reset taken in %0d, previous in %0d",
                          env.cycle, i, junk[i].hs_cycle, junk[i-1].hs_cycle));
        end
      end
      check(env.sources[9].discarded - discarded == 100,
            $sformatf("cycle %0d source 9: %0d requests discarded, expected 100", env.cycle,
                      env.sources[9].discarded - discarded));

      // Last cycle in reset and first cycle after it
      env.resets.held[9] = 1'b0;
      last_in_reset = with_tag(mem(OP_FETCH_ADD, 1'b1, 12'h5, 1'b0, 64'd1), 9, 6'd50);
      env.master.injected.put(last_in_reset);
      env.wait_cycles(1);
      first_after = with_tag(mem(OP_FETCH_ADD, 1'b1, 12'h5, 1'b0, 64'd1), 9, 6'd51);
      env.master.injected.put(first_after);
      env.wait_item(last_in_reset);
      env.wait_item(first_after);
      check(last_in_reset.discarded, $sformatf("cycle %0d source 9: request in the last reset cycle %0d not discarded",
                                               env.cycle, last_in_reset.hs_cycle));
      check(first_after.hs_cycle == last_in_reset.hs_cycle + 1,
            $sformatf("cycle %0d source 9: first request after reset taken in %0d, expected %0d",
                      env.cycle, first_after.hs_cycle, last_in_reset.hs_cycle + 1));
      check_prompt(first_after, "first request after a source reset");

      // Source resets in random traffic with stalls
      env.ready.stall_pct = 20;
      env.resets.random_rate = 20;
      random_phase(5000);
      env.resets.random_rate = 0;
      env.wait_cycles(50);
      check_balanced();

      // Block reset in mid-traffic, then a request in the first cycles
      env.ready.stall_pct  = 0;
      env.ready.stall_left = 0;
      env.set_random(1);
      env.wait_cycles(500);
      env.present_in_first = $test$plusargs("REQ_IN_R");
      env.resets.block_reset(3);
      env.wait_cycles(1);
      at_release = with_tag(mem(OP_FETCH_ADD, 1'b1, 12'h7, 1'b0, 64'd1), 3, 6'd7);
      env.master.hold_off = 1;
      env.set_random(0);
      while (env.resets.rst_n !== 1'b1) env.wait_cycles(1);
      env.master.hold_off = 0;
      env.master.injected.put(at_release);
      env.wait_item(at_release);
      check(!at_release.discarded && at_release.hs_cycle == env.resets.release_cycle + 1,
            $sformatf("cycle %0d: request after the block reset taken in %0d, expected %0d",
                      env.cycle, at_release.hs_cycle, env.resets.release_cycle + 1));
      check_prompt(at_release, "request after the block reset");
      env.present_in_first = 0;
      env.wait_cycles(30);
      env.quiesce();
      check_balanced();
    endtask

  endclass

  // ==========================================================================
  // fab_tag_reuse
  // ==========================================================================
  class test_fab_tag_reuse extends sau_fab_test;

    function new(sau_fab_env env);
      super.new(env);
    endfunction

    function bit data_set(sau_fab_item items [$], logic [63:0] expected [$]);
      logic [63:0] seen [$];
      foreach (items[i]) seen.push_back(items[i].rsp.data);
      seen.sort();
      expected.sort();
      return seen == expected;
    endfunction

    task body();
      sau_fab_item pair [$];
      sau_fab_item group [$];
      sau_fab_item all [$];
      sau_fab_item item;

      env.master.gap_pct = 0;
      item = mem(OP_SWAP, 1'b1, 12'h050, 1'b0, 64'd1000);
      env.request(0, item);

      // Same source and tag twice, back to back
      pair.push_back(with_tag(mem(OP_FETCH_ADD, 1'b1, 12'h050, 1'b0, 64'd1), 4, 6'd17));
      pair.push_back(with_tag(mem(OP_FETCH_ADD, 1'b1, 12'h050, 1'b0, 64'd10), 4, 6'd17));
      foreach (pair[i]) env.master.injected.put(pair[i]);
      wait_all(pair);
      check(data_set(pair, '{64'd1000, 64'd1001}),
            $sformatf("cycle %0d source 4 tag 17: expected data 1000 and 1001, seen %0d and %0d",
                      env.cycle, pair[0].rsp.data, pair[1].rsp.data));

      // Three with one tag, all pending at once under a stall
      env.ready.forced_low = 1;
      env.wait_cycles(2);
      group.push_back(with_tag(mem(OP_SWAP, 1'b1, 12'h050, 1'b0, 64'd500), 4, 6'd5));
      group.push_back(with_tag(mem(OP_FETCH_ADD, 1'b1, 12'h050, 1'b0, 64'd1), 4, 6'd5));
      group.push_back(with_tag(mem(OP_FETCH_ADD, 1'b1, 12'h050, 1'b0, 64'd2), 4, 6'd5));
      foreach (group[i]) env.master.injected.put(group[i]);
      env.wait_cycles(30);
      env.ready.forced_low = 0;
      wait_all(group);
      check(data_set(group, '{64'd1011, 64'd500, 64'd501}),
            $sformatf("cycle %0d source 4 tag 5: expected data 1011, 500 and 501", env.cycle));

      // One tag on every source at once
      group.delete();
      for (int s = 0; s < NumSources; s++) begin
        item = with_tag(mem(OP_FETCH_ADD, 1'b0, 12'h051, s[0], 64'd1), s, 6'd33);
        group.push_back(item);
        env.master.injected.put(item);
      end
      wait_all(group);
      foreach (group[i]) check_ok(group[i], "fetch-add with a shared tag");

      // Tag reused in the cycle after its response
      for (int i = 0; i < 20; i++) begin
        item = with_tag(mem(OP_FETCH_ADD, 1'b1, 12'h052, 1'b0, 64'd1), 7, 6'd9);
        env.master.injected.put(item);
        env.wait_item(item);
        check_prompt(item, "reused tag");
      end

      // A take and an atomic on one tag, and every tag of one source in flight
      group.delete();
      group.push_back(with_tag(lock_op(OP_TAKE, 8'd12), 2, 6'd3));
      group.push_back(with_tag(mem(OP_FETCH_ADD, 1'b1, 12'h052, 1'b0, 64'd1), 2, 6'd3));
      foreach (group[i]) env.master.injected.put(group[i]);
      wait_all(group);
      foreach (group[i]) check_ok(group[i], "take and atomic on one tag");
      env.ready.forced_low = 1;
      env.wait_cycles(2);
      all.delete();
      for (int t = 0; t < NumTags; t++) begin
        item = with_tag(mem(OP_FETCH_XOR, 1'b1, 12'h053, 1'b0, 64'(t)), 2, 6'(t));
        all.push_back(item);
        env.master.injected.put(item);
      end
      env.wait_cycles(100);
      env.ready.forced_low = 0;
      wait_all(all);
      foreach (all[i]) check_ok(all[i], "tag of a full table");
      env.wait_cycles(20);
    endtask

  endclass

  // ==========================================================================
  // fab_random
  // ==========================================================================
  class test_fab_random extends sau_fab_test;

    function new(sau_fab_env env);
      super.new(env);
    endfunction

    task body();
      int unsigned cycles = 8000;
      void'($value$plusargs("CYCLES=%d", cycles));

      fork
        env.supervisor();
      join_none
      fill_words(0, NumWords);
      program_registers();
      enable_doorbells();

      env.frame.period       = 3000;
      env.frame.jitter       = 500;
      env.ready.stall_pct    = 15;
      env.resets.random_rate = 5;
      env.apb.random_on      = 1;
      env.master.gap_pct     = 20;
      random_phase(cycles);
      env.resets.random_rate = 0;
      env.wait_cycles(50);
      check_balanced();
    endtask

  endclass

  `include "sau_fab_tests_bins.svh"
  `include "sau_fab_tests_cover.svh"
  `include "sau_fab_tests_alloc.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function automatic sau_fab_test create_test(string name, sau_fab_env env);
    test_fab_smoke        smoke;
    test_fab_order        order;
    test_fab_full         full;
    test_fab_backpressure backpressure;
    test_fab_reset        reset;
    test_fab_tag_reuse    tag_reuse;
    test_fab_random       random;
    test_fab_bins         fab_bins;
    test_fab_held_completion held_completion;
    test_fab_alloc_overlap   alloc_overlap;
    case (name)
      "fab_smoke":        begin smoke = new(env);        return smoke;        end
      "fab_order":        begin order = new(env);        return order;        end
      "fab_full":         begin full = new(env);         return full;         end
      "fab_backpressure": begin backpressure = new(env); return backpressure; end
      "fab_reset":        begin reset = new(env);        return reset;        end
      "fab_tag_reuse":    begin tag_reuse = new(env);    return tag_reuse;    end
      "fab_random":       begin random = new(env);       return random;       end
      "fab_bins":         begin fab_bins = new(env);     return fab_bins;     end
      "fab_held_completion": begin held_completion = new(env); return held_completion; end
      "fab_alloc_overlap":   begin alloc_overlap = new(env);   return alloc_overlap;   end
      default:            return null;
    endcase
  endfunction

endpackage
