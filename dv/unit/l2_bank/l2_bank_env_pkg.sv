// ============================================================================
// l2_bank_env_pkg.sv
// L2 bank environment and tests
// ============================================================================
package l2_bank_env_pkg;

  import sau_l2_pkg::*;
  import l2_bank_model_pkg::*;
  import l2_bank_agents_pkg::*;

  class bank_env;
    virtual l2_bank_if vif;
    bank_shape         shape;
    bank_model         model;
    ingress_agent      ingress;
    response_agent     responder;
    memory_agent       memory;
    walker_agent       walker;
    string             prefix;
    int                cycle;
    int                random_cycles;
    int                cycle_limit;
    int                trace_from;
    int                trace_to;

    // Bank events summed over a test
    int                event_misses;
    int                event_writebacks;
    int                event_atomics;
    int                event_invalidations;

    // Port resets driven by the random tests
    int                reset_until[MaxPorts];
    int                reset_percent;

    function new(virtual l2_bank_if vif, sau_l2_cfg_t cfg, string name, int random_cycles);
      this.vif           = vif;
      this.random_cycles = random_cycles;
      prefix             = {name, " "};
      shape              = new(name, cfg);
      model              = new(shape, prefix);
      ingress            = new(shape, model);
      responder          = new(shape, model);
      memory             = new(shape, model);
      walker             = new(shape, model);
      cycle              = 0;
      cycle_limit        = 400000;
      if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
      if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    endfunction

    // One line a cycle of what crossed the bank's ports
    function void trace();
      string text;
      text = $sformatf("%scycle %0d (time %0t):", prefix, cycle, $time);
      if (ingress.offer != null) begin
        text = {text, $sformatf(" offer p%0d %s line %h pair %0d%s", ingress.offer.req.port,
                                ingress.offer.req.op.name(), ingress.offer.line,
                                shape.pair_of(ingress.offer.line), vif.new_accept ? " taken" : "")};
      end else if (!vif.new_accept) begin
        text = {text, " closed"};
      end
      if (vif.hazard.valid) begin
        text = {text, $sformatf(" hazard %h pair %0d", vif.hazard.line, vif.hazard.pair)};
      end
      if (vif.fill_req.valid) begin
        text = {text, $sformatf(" fill t%0d %h%s", vif.fill_req.tracker, vif.fill_req.line,
                                vif.fill_req_ready ? " taken" : "")};
      end
      if (vif.fill_beat.valid) begin
        text = {text, $sformatf(" beat t%0d.%0d%s", vif.fill_beat.tracker, vif.fill_beat.beat,
                                vif.fill_beat.error ? " error" : "")};
      end
      if (vif.wb.valid) text = {text, $sformatf(" wb t%0d %h", vif.wb.tracker, vif.wb.line)};
      if (vif.wb_done.valid) text = {text, $sformatf(" b t%0d", vif.wb_done.tracker)};
      if (vif.walk.valid) begin
        text = {text, $sformatf(" walk %0d/%0d%s", vif.walk.set, vif.walk.way,
                                vif.walk_ready ? " taken" : "")};
      end
      if (vif.walk_result.valid) begin
        text = {text, $sformatf(" result%s%s", vif.walk_result.retry ? " retry" : "",
                                vif.walk_result.writeback ? " writeback" : "")};
      end
      if (vif.bout.valid) begin
        text = {text, $sformatf(" answer p%0d tag %0d status %0d", vif.bout.port, vif.bout.tag,
                                vif.bout.status)};
      end
      for (int p = 0; p < shape.num_ports; p++) begin
        if (vif.inv[p].valid) begin
          text = {text, $sformatf(" inv p%0d %h%s", p, vif.inv[p].line,
                                  vif.inv_grant[p] ? " granted" : "")};
        end
        if (vif.inv_ack[p].valid) text = {text, $sformatf(" ack p%0d", p)};
      end
      $display("%s", text);
    endfunction

    // ========================================================================
    // Cycle
    // ========================================================================
    task automatic step();
      // A design that hangs or fails everywhere ends the run
      if (model.failed > 200 || cycle > cycle_limit) begin
        $display("%sstopped at cycle %0d with %0d failures", prefix, cycle, model.failed);
        $display("%0d passed, %0d failed", model.passed, model.failed + 1);
        $fatal(1, "L2 bank tests stopped");
      end
      @(posedge vif.clk);
      #1;
      drive_resets();
      memory.drive(vif, cycle);
      responder.drive_acks(vif, cycle);
      walker.drive(vif);
      #1;
      ingress.drive(vif);
      #1;
      responder.drive_grants(vif, cycle);
      @(negedge vif.clk);
      if (cycle >= trace_from && cycle <= trace_to) trace();
      sample();
      cycle++;
    endtask

    function void drive_resets();
      for (int p = 0; p < MaxPorts; p++) begin
        bit down;
        down = cycle < reset_until[p];
        if (down && !ingress.in_reset[p]) begin
          ingress.reset_port(p);
          responder.reset_port(p, cycle);
          model.port_reset(p, cycle);
        end else if (!down) begin
          ingress.in_reset[p]   = 0;
          responder.in_reset[p] = 0;
        end
        vif.in_reset[p] = down;
      end
    endfunction

    // Order within a cycle: responses, write-backs, fill reads, beats and
    // B responses, invalidations, admissions, walker
    function void sample();
      if ($isunknown({vif.new_accept, vif.hazard.valid, vif.bout.valid, vif.done.valid,
                      vif.fill_req.valid, vif.wb.valid, vif.walk_ready, vif.walk_result.valid,
                      vif.walk_busy})) begin
        model.check(0, cycle, "unknown valid or ready out of the bank");
      end
      for (int p = 0; p < MaxPorts; p++) begin
        if ($isunknown(vif.inv[p].valid)) model.check(0, cycle, "unknown invalidation valid");
      end
      if (vif.done.valid || vif.bout.valid) begin
        model.check(vif.done.valid == vif.bout.valid, cycle, "done_o and bout_o differ in valid");
      end
      if (vif.bout.valid) begin
        model.respond(vif.bout, vif.done, cycle);
        ingress.answered(vif.bout.port, vif.bout.tag);
      end
      memory.sample_writeback(vif, cycle);
      memory.sample_fill_request(vif, cycle);
      memory.sample_beats(cycle);
      responder.sample(vif, cycle);
      ingress.sample(vif, cycle);
      ingress.check_hazard(vif, cycle);
      walker.sample(vif, cycle);
      event_misses        += vif.events.miss;
      event_writebacks    += vif.events.writeback;
      event_atomics       += vif.events.atomic;
      event_invalidations += vif.events.invalidations;
    endfunction

    task automatic wait_cycles(int count);
      repeat (count) step();
    endtask

    function bit quiet();
      return model.outstanding() == 0 && ingress.queued() == 0 && memory.idle() &&
             responder.idle() && !walker.active && !vif.walk_busy;
    endfunction

    task automatic wait_quiet(string what, int limit = 4000);
      int waited;
      waited = 0;
      while (!quiet() && waited < limit) begin
        step();
        waited++;
      end
      model.check(quiet(), cycle, {"bank not quiet after ", what});
      if (!quiet()) begin
        foreach (model.inflight[k]) begin
          $display("  %sstill in flight since cycle %0d: %s", prefix,
                   model.inflight[k].accept_cycle, model.inflight[k].describe());
        end
        $display("  %squeued %0d, fills %0d, write-backs %0d, walker %0d", prefix,
                 ingress.queued(), memory.fills.size(), memory.writebacks.size(), walker.active);
      end
      // Two more cycles so that trackers ending on the last answer are seen
      wait_cycles(2);
    endtask

    // ========================================================================
    // Reset and test frame
    // ========================================================================
    // Block reset asserted with every input idle
    function void hold_reset();
      vif.rst_n          = 1'b0;
      vif.new_valid      = 1'b0;
      vif.new_req        = '0;
      vif.in_reset       = '0;
      vif.inv_grant      = '0;
      vif.inv_ack        = '0;
      vif.fill_req_ready = 1'b0;
      vif.fill_beat      = '0;
      vif.wb_done        = '0;
      vif.walk           = '0;
    endfunction

    task automatic reset_bank();
      hold_reset();
      repeat (3) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      ingress.clear();
      responder.clear();
      memory.clear();
      memory.defaults();
      walker.clear();
      model.block_reset();
      foreach (reset_until[p]) reset_until[p] = 0;
      reset_percent       = 0;
      event_misses        = 0;
      event_writebacks    = 0;
      event_atomics       = 0;
      event_invalidations = 0;
    endtask

    task automatic begin_test(string name);
      reset_bank();
      $display("%stest %s", prefix, name);
    endtask

    // Every test ends quiet, flushed and with the bank's events matching
    task automatic end_test(string name);
      wait_quiet(name);
      $display("%s  %0d answered, %0d hazard holds, %0d invalidations, %0d fills, %0d write-backs, %0d bus errors",
               prefix, model.answered, ingress.hazard_holds, responder.grants, model.fills_seen,
               model.writebacks_seen, model.bus_errors_seen);
      walk(L2_MAINT_FLUSH);
      model.flushed(cycle);
      model.check(event_misses == model.fills_seen, cycle,
                  $sformatf("%0d miss events for %0d fills", event_misses, model.fills_seen));
      model.check(event_writebacks == model.writebacks_seen, cycle,
                  $sformatf("%0d write-back events for %0d write-backs", event_writebacks,
                            model.writebacks_seen));
      model.check(event_atomics == model.atomics_done, cycle,
                  $sformatf("%0d atomic events for %0d atomics", event_atomics,
                            model.atomics_done));
      if (!model.port_reset_seen) begin
        model.check(event_invalidations == model.grants_seen, cycle,
                    $sformatf("%0d invalidation events for %0d sent", event_invalidations,
                              model.grants_seen));
      end
    endtask

    task automatic walk(sau_l2_maint_e kind);
      int start;
      start = cycle;
      walker.start(kind);
      while (walker.active && cycle < start + 20 * walker.total + 2000) step();
      wait_quiet($sformatf("walk %s", kind.name()));
    endtask

    // ========================================================================
    // Requests
    // ========================================================================
    function int accelerator(int index);
      return shape.num_cores + (index % (shape.num_ports - shape.num_cores));
    endfunction

    function int core(int index);
      return index % shape.num_cores;
    endfunction

    function bit [31:0] address(line_t line, int byte_offset);
      return {line, 6'(byte_offset)};
    endfunction

    function bit [127:0] random_chunk();
      return {$urandom(), $urandom(), $urandom(), $urandom()};
    endfunction

    task automatic send(output bank_item item, input int port, input bit [4:0] op,
                        input line_t line, input int byte_offset = 0,
                        input bit [15:0] mask = 16'hffff, input bit [127:0] data = '0,
                        input bit size64 = 1, input bit keep = 0);
      item = ingress.push(port, op, address(line, byte_offset), mask, data, size64, keep);
      for (int waited = 0; item == null; waited++) begin
        if (waited == 4000) begin
          model.check(0, cycle, $sformatf("port %0d never had room for a request", port));
          item = new(-1, '0);
          return;
        end
        step();
        item = ingress.push(port, op, address(line, byte_offset), mask, data, size64, keep);
      end
    endtask

    task automatic read(int port, line_t line);
      bank_item item;
      send(item, port, L2_READ, line, 0, 16'hffff);
    endtask

    task automatic write(int port, line_t line, int chunk, bit [127:0] data, bit keep = 0);
      bank_item item;
      send(item, port, L2_WRITE, line, chunk * 16, 16'hffff, data, 0, keep);
    endtask

    task automatic wait_accepted(bank_item item, int limit = 2000);
      int waited;
      waited = 0;
      while (item.accept_cycle < 0 && waited < limit) begin
        step();
        waited++;
      end
    endtask

    function bank_item random_request(int port, line_t pool[$]);
      line_t      line;
      int         pick;
      bit [4:0]   op;
      int         offset;
      bit [15:0]  mask;
      bit [127:0] data;
      bit         size64;

      line   = pool[$urandom_range(0, pool.size() - 1)];
      pick   = $urandom_range(0, 99);
      offset = $urandom_range(0, 3) * 16;
      mask   = 16'($urandom());
      if (mask == 0) mask = 16'h8001;
      data   = random_chunk();
      size64 = 1'($urandom());
      if (pick < 18) begin
        op = L2_READ;
      end else if (pick < 36) begin
        op = L2_READ_LINE;
      end else if (pick < 62) begin
        op = L2_WRITE;
        if (chance(30)) mask = 16'hffff;
      end else if (pick < 92) begin
        op     = 5'($urandom_range(0, 9));
        offset = size64 ? $urandom_range(0, 7) * 8 : $urandom_range(0, 15) * 4;
        // Small operands make compare-and-swap succeed now and then
        if (chance(60)) data = {64'($urandom_range(0, 3)), 64'($urandom_range(0, 3))};
      end else if (pick < 95) begin
        op = 5'($urandom_range(10, 15));
      end else if (pick < 97) begin
        op     = 5'($urandom_range(0, 9));
        offset = size64 ? $urandom_range(0, 7) * 8 + 4 : $urandom_range(0, 15) * 4 + 2;
      end else begin
        op   = chance(50) ? L2_READ : L2_WRITE;
        mask = '0;
      end
      return ingress.push(port, op, address(line, offset), mask, data, size64, chance(50));
    endfunction

    // Random requests from every port on a few lines
    task automatic random_traffic(int cycles, line_t pool[$], int rate);
      repeat (cycles) begin
        for (int p = 0; p < shape.num_ports; p++) begin
          if (reset_percent > 0 && shape.is_core(p) && cycle >= reset_until[p] + 20 &&
              $urandom_range(0, 999) < reset_percent) begin
            reset_until[p] = cycle + 1 + $urandom_range(1, 30);
          end
          if (chance(2)) ingress.drain_epoch[p] = !ingress.drain_epoch[p];
          if (ingress.can_push(p) && chance(rate)) void'(random_request(p, pool));
        end
        step();
      end
    endtask

    function void add_lines(ref line_t pool[$], input int set, input int first_tag,
                            input int count);
      for (int t = 0; t < count; t++) pool.push_back(shape.line_of(set, first_tag + t));
    endfunction

    function void expect_latency(bank_item item, int cycles, string what);
      model.check(item.answer_cycle >= 0 && item.answer_cycle - item.accept_cycle == cycles, cycle,
                  $sformatf("%s answered %0d cycles after admission, expected %0d", what,
                            item.answer_cycle - item.accept_cycle, cycles));
    endfunction

    // ========================================================================
    // Tests: timing
    // ========================================================================
    task automatic test_latency();
      bank_item item;
      line_t    line;
      int       accel;

      begin_test("latency");
      memory.ready_percent = 100;
      memory.beat_gap      = 0;
      line                 = shape.line_of(1, 5);
      accel                = accelerator(0);

      // Uncontended miss: read in d + 1, response 7 cycles after the last beat
      send(item, accel, L2_READ, line, 16, 16'hffff);
      wait_quiet("miss");
      model.check(memory.last_fill_cycle == item.accept_cycle + 4, cycle,
                  $sformatf("fill read taken %0d cycles after admission, expected 4",
                            memory.last_fill_cycle - item.accept_cycle));
      model.check(item.answer_cycle == memory.last_beat_cycle + 7, cycle,
                  $sformatf("miss answered %0d cycles after the last beat, expected 7",
                            item.answer_cycle - memory.last_beat_cycle));

      // Hits on a line without sharers
      send(item, accel, L2_READ, line, 32, 16'h0ff0);
      wait_quiet("read");
      expect_latency(item, HitCycles, "read hit");
      send(item, accel, L2_READ_LINE, line);
      wait_quiet("accelerator line read");
      expect_latency(item, HitCycles, "accelerator line read");
      send(item, accel, L2_WRITE, line, 0, 16'hf00f, random_chunk());
      wait_quiet("write");
      expect_latency(item, HitCycles, "write hit");
      send(item, accel, L2_FETCH_ADD, line, 8, 16'hffff, 128'd3, 1);
      wait_quiet("atomic");
      expect_latency(item, HitCycles, "atomic hit");
      send(item, core(0), L2_READ_LINE, line);
      wait_quiet("core line read");
      expect_latency(item, HitCycles, "core line read");

      // The only sharer writes with keep: nothing to invalidate
      send(item, core(0), L2_WRITE, line, 48, 16'h00ff, random_chunk(), 0, 1);
      wait_quiet("write with keep");
      expect_latency(item, HitCycles, "write with keep by the only sharer");

      // Ingress check errors
      send(item, accel, 5'h0b, line);
      wait_quiet("bad opcode");
      expect_latency(item, HitCycles, "bad opcode");
      send(item, accel, L2_SWAP, line, 4, 16'hffff, 128'd1, 1);
      wait_quiet("misaligned");
      expect_latency(item, HitCycles, "misaligned atomic");
      send(item, core(1), L2_READ_LINE, line, 0, 16'h0);
      wait_quiet("line read ignores mask");
      expect_latency(item, HitCycles, "line read with an empty mask");
      send(item, accel, L2_WRITE, line, 0, 16'h0);
      wait_quiet("empty mask");
      expect_latency(item, HitCycles, "empty mask");

      // Without keep the writer's own copy goes first. The acknowledgment
      // counts a cycle after it arrives and the parked write is re-admitted
      // in the cycle after that, so it is answered 7 cycles after the ack.
      send(item, core(0), L2_WRITE, line, 16, 16'hffff, random_chunk(), 0, 0);
      wait_quiet("write without keep");
      model.check(item.answer_cycle - item.accept_cycle > HitCycles, cycle,
                  "write without keep by a sharer answered at the hit latency");
      model.check(item.answer_cycle == responder.last_ack_cycle + 7, cycle,
                  $sformatf("write answered %0d cycles after its invalidation's ack, expected 7",
                            item.answer_cycle - responder.last_ack_cycle));
      end_test("latency");
    endtask

    // Same-word atomics from many ports, one a cycle
    task automatic test_same_word_atomics();
      bank_item items[$];
      bank_item item;
      line_t    line;
      int       ports;

      begin_test("same_word_atomics");
      line = shape.line_of(0, 3);
      read(accelerator(0), line);
      wait_quiet("warm");

      ports = shape.num_ports < 8 ? shape.num_ports : 8;
      for (int p = 0; p < ports; p++) begin
        send(item, p, 5'(p % 10), line, 16, 16'hffff, {64'($urandom()), 64'($urandom_range(0, 9))}, 1);
        items.push_back(item);
      end
      wait_quiet("atomics");
      items.sort() with (item.accept_cycle);
      foreach (items[i]) begin
        expect_latency(items[i], HitCycles, "same-word atomic");
        // Park credit allows one a cycle only with more than three entries
        if (i > 0 && shape.park_entries > 3) begin
          model.check(items[i].accept_cycle == items[i-1].accept_cycle + 1, cycle,
                      "same-word atomics not admitted one a cycle");
        end
      end

      // One port: swap, compare-and-swap that succeeds, add, both halves
      items.delete();
      send(item, accelerator(0), L2_SWAP, line, 16, 16'hffff, {64'd0, 64'd5}, 1);
      items.push_back(item);
      send(item, accelerator(0), L2_CAS, line, 16, 16'hffff, {64'd5, 64'd7}, 1);
      items.push_back(item);
      send(item, accelerator(0), L2_FETCH_ADD, line, 20, 16'hffff, {64'd0, 64'hffff_ffff}, 0);
      items.push_back(item);
      send(item, accelerator(0), L2_UMAX, line, 16, 16'hffff, {64'd0, 64'd9}, 0);
      items.push_back(item);
      wait_quiet("one port atomics");
      model.check(items[1].answer_data[63:0] == 64'd5 && items[2].answer_data[63:0] == 64'd0 &&
                  items[3].answer_data[63:0] == 64'd7, cycle, "swap, compare-and-swap and halves");
      foreach (items[i]) expect_latency(items[i], HitCycles, "one-port atomic");
      end_test("same_word_atomics");
    endtask

    // ========================================================================
    // Tests: design review cases
    // ========================================================================
    // JL-1: partial writes and a line read right behind a write
    task automatic test_jl1();
      bank_item first;
      bank_item second;
      bank_item item;
      line_t    line;
      int       accel;

      begin_test("jl1_forwarding");
      accel = accelerator(0);
      for (int gap = 1; gap <= 3; gap++) begin
        line = shape.line_of(1, 20 + gap);
        read(accel, line);
        wait_quiet("warm");
        send(first, accel, L2_WRITE, line, 0, 16'h0f0f, random_chunk());
        wait_accepted(first);
        wait_cycles(gap - 1);
        send(second, accel, L2_WRITE, line, 16, 16'hf0f0, random_chunk());
        wait_accepted(second);
        model.check(second.accept_cycle == first.accept_cycle + gap, cycle,
                    $sformatf("partial writes admitted %0d apart, wanted %0d",
                              second.accept_cycle - first.accept_cycle, gap));
        send(item, accel, L2_READ_LINE, line);
        wait_quiet("partial writes");

        // Same chunk, then a core's line read right behind
        send(first, accel, L2_WRITE, line, 32, 16'h00ff, random_chunk());
        wait_accepted(first);
        wait_cycles(gap - 1);
        send(second, core(1), L2_READ_LINE, line);
        wait_accepted(second);
        model.check(second.accept_cycle == first.accept_cycle + gap, cycle,
                    "line read not admitted behind the write");
        wait_quiet("line read behind write");
        write(accelerator(1), line, 3, random_chunk());
        wait_quiet("write after line read");
      end
      end_test("jl1_forwarding");
    endtask

    // JL-2: two cores read one line in consecutive cycles, then a write
    task automatic test_jl2();
      bank_item first;
      bank_item second;
      bank_item writer;
      line_t    line;
      int       reader_a;
      int       reader_b;
      int       grants;

      begin_test("jl2_sharers");
      reader_a = shape.num_cores > 2 ? 2 : 0;
      reader_b = shape.num_cores > 6 ? 6 : 1;
      for (int variant = 0; variant < 2; variant++) begin
        line = shape.line_of(2, 30 + variant);
        read(accelerator(0), line);
        wait_quiet("warm");
        grants = responder.grants;
        send(first, reader_a, L2_READ_LINE, line);
        send(second, reader_b, L2_READ_LINE, line);
        if (variant == 1) begin
          send(writer, accelerator(0), L2_WRITE, line, 0, 16'hffff, random_chunk());
        end
        wait_accepted(second);
        model.check(second.accept_cycle == first.accept_cycle + 1, cycle,
                    "line reads not admitted in consecutive cycles");
        if (variant == 0) begin
          wait_quiet("line reads");
          send(writer, accelerator(0), L2_WRITE, line, 0, 16'hffff, random_chunk());
        end
        wait_quiet("write to a shared line");
        model.check(responder.grants == grants + 2, cycle,
                    $sformatf("%0d invalidations for two sharers", responder.grants - grants));
      end
      end_test("jl2_sharers");
    endtask

    // JL-3: a miss takes a clean victim, then every old line of the set is written
    task automatic test_jl3();
      bank_item item;
      line_t    old_lines[$];
      int       set;

      begin_test("jl3_clean_victim");
      set = shape.sets > 3 ? 3 : 1;
      for (int w = 0; w < shape.ways; w++) begin
        old_lines.push_back(shape.line_of(set, 40 + w));
        read(accelerator(w), old_lines[w]);
      end
      wait_quiet("set filled");

      send(item, accelerator(0), L2_READ, shape.line_of(set, 60), 0);
      send(item, accelerator(0), L2_READ, shape.line_of(set, 61), 0);
      foreach (old_lines[w]) write(accelerator(1), old_lines[w], w % 4, random_chunk());
      wait_quiet("writes to the old lines");
      foreach (old_lines[w]) read(accelerator(2), old_lines[w]);
      wait_quiet("read back");
      end_test("jl3_clean_victim");
    endtask

    // JL-4: a parked write and a younger write of its port around re-admission
    task automatic test_jl4();
      bank_item first;
      bank_item second;
      line_t    line;
      int       port;
      int       grants;

      begin_test("jl4_readmission");
      port = accelerator(0);
      grants = 0;
      for (int offset = -3; offset <= 5; offset++) begin
        // Parked on a fill
        line = shape.line_of((offset + 3) % shape.sets, 70 + offset);
        memory.hold_fills = 1;
        memory.beat_gap   = 0;
        send(first, port, L2_WRITE, line, 0, 16'hffff, 128'd1);
        while (!memory.fill_pending(line)) step();
        wait_cycles(4);
        for (int t = -3; t <= 6; t++) begin
          if (t == 0) memory.release_fills();
          if (t == offset) send(second, port, L2_WRITE, line, 0, 16'hffff, 128'd2);
          step();
        end
        memory.hold_fills = 0;
        wait_quiet("writes around a fill");
        read(accelerator(1), line);
        wait_quiet("read back");

        // Parked on invalidations
        send(first, core(0), L2_READ_LINE, line);
        wait_quiet("sharer");
        responder.hold_acks = 1;
        grants              = responder.grants;
        send(first, port, L2_WRITE, line, 16, 16'hffff, 128'd3);
        while (responder.grants == grants && cycle < first.accept_cycle + 400) step();
        wait_cycles(3);
        for (int t = -3; t <= 6; t++) begin
          if (t == 0) responder.hold_acks = 0;
          if (t == offset) send(second, port, L2_WRITE, line, 16, 16'hffff, 128'd4);
          step();
        end
        wait_quiet("writes around invalidations");
        read(accelerator(1), line);
        wait_quiet("read back");
      end
      end_test("jl4_readmission");
    endtask

    // ========================================================================
    // Tests: limits
    // ========================================================================
    // Every way of a set reserved by held fills, with the park buffer full
    task automatic test_ways_reserved();
      bank_item hit;
      bank_item item;
      line_t    other;
      int       set;
      int       accepted;
      int       refused;

      begin_test("ways_reserved");
      set   = shape.sets > 4 ? 4 : 0;
      other = shape.line_of((set + 1) % shape.sets, 90);
      read(accelerator(0), other);
      wait_quiet("warm");

      // A hit goes on while all but one way are reserved
      memory.hold_fills = 1;
      for (int w = 0; w < shape.ways - 1; w++) begin
        send(item, w % shape.num_ports, L2_READ, shape.line_of(set, 80 + w), 0);
      end
      wait_accepted(item);
      wait_cycles(6);
      send(hit, accelerator(1), L2_READ, other, 0);
      wait_accepted(hit);
      wait_cycles(8);
      expect_latency(hit, HitCycles, "hit with the fills held");

      send(item, accelerator(0), L2_READ, shape.line_of(set, 80 + shape.ways - 1), 0);
      wait_accepted(item);
      for (int waited = 0; waited < 80 && memory.fills.size() < shape.ways; waited++) step();
      wait_cycles(4);
      model.check(memory.fills.size() == shape.ways, cycle,
                  $sformatf("%0d fills held for %0d ways", memory.fills.size(), shape.ways));

      // More misses on the set, and new requests stop at the park buffer
      accepted = ingress.accepts;
      refused  = ingress.refused_cycles;
      for (int extra = 0; extra < 3; extra++) begin
        void'(ingress.push(extra % shape.num_ports, L2_READ, address(shape.line_of(set, 100 + extra), 0),
                           16'hffff, '0, 0, 0));
      end
      wait_cycles(30);
      model.check(memory.fills.size() == shape.ways, cycle, "a fill issued with no way free");
      model.check(ingress.accepts - accepted <= shape.park_entries - shape.ways, cycle,
                  $sformatf("%0d admitted with %0d park entries free", ingress.accepts - accepted,
                            shape.park_entries - shape.ways));
      model.check(ingress.refused_cycles - refused >= 20, cycle, "park buffer full not refused");

      // Free the fills one at a time
      for (int guard = 0; guard < 200 && !quiet(); guard++) begin
        memory.release_oldest_fill();
        wait_cycles(12);
      end
      memory.hold_fills = 0;
      memory.release_fills();
      wait_quiet("reserved ways");
      end_test("ways_reserved");
    endtask

    // Every tracker busy, some on dirty victims; a write with a sharer waits
    task automatic test_trackers_busy();
      bank_item item;
      line_t    shared;
      int       set;
      int       victims;
      int       others;

      begin_test("trackers_busy");
      set    = 0;
      shared = shape.line_of(1, 110);
      send(item, core(0), L2_READ_LINE, shared);
      for (int w = 0; w < shape.ways; w++) write(accelerator(w), shape.line_of(set, 111 + w), 0,
                                                 random_chunk());
      wait_quiet("dirty set");

      memory.hold_fills      = 1;
      memory.hold_writebacks = 1;
      victims = shape.wb_buffers < shape.trackers / 2 ? shape.wb_buffers : shape.trackers / 2;
      others  = shape.trackers - 2 * victims;
      for (int v = 0; v < victims; v++) begin
        send(item, accelerator(v), L2_READ, shape.line_of(set, 120 + v), 0);
      end
      for (int t = 0; t < others; t++) begin
        send(item, core(t), L2_READ, shape.line_of(1 + t % (shape.sets - 1), 130 + t), 0);
      end
      for (int waited = 0; waited < 80 && memory.fills.size() < victims + others; waited++) step();
      wait_cycles(4);
      model.check(memory.fills.size() == victims + others &&
                  memory.writebacks.size() == victims, cycle,
                  $sformatf("%0d fills and %0d write-backs with every tracker busy",
                            memory.fills.size(), memory.writebacks.size()));
      void'(ingress.push(shape.num_ports - 1, L2_WRITE, address(shared, 0), 16'hffff,
                         random_chunk(), 0, 0));
      void'(ingress.push(core(shape.num_cores - 1), L2_READ, address(shape.line_of(1, 140), 0),
                         16'hffff, '0, 0, 0));
      wait_cycles(24);
      model.check(responder.grants == 0, cycle, "invalidation sent with no tracker free");
      model.check(memory.fills.size() == victims + others, cycle,
                  "fill read with no tracker free");
      memory.hold_fills = 0;
      memory.release_fills();
      memory.release_writebacks();
      wait_quiet("trackers busy");
      end_test("trackers_busy");
    endtask

    // A parked line takes every park entry
    task automatic test_park_full();
      bank_item item;
      line_t    line;
      int       accepted;
      int       refused;

      begin_test("park_full");
      line              = shape.line_of(1, 120);
      memory.hold_fills = 1;
      accepted          = ingress.accepts;
      refused           = ingress.refused_cycles;
      for (int p = 0; p < shape.num_ports; p++) begin
        for (int n = 0; n < 2; n++) begin
          item = ingress.push(p, n == 0 ? L2_READ : L2_WRITE, address(line, 16 * n), 16'hffff,
                              random_chunk(), 0, 0);
        end
      end
      wait_cycles(40);
      model.check(ingress.accepts - accepted == shape.park_entries, cycle,
                  $sformatf("%0d requests parked in %0d entries", ingress.accepts - accepted,
                            shape.park_entries));
      model.check(ingress.refused_cycles - refused >= 30, cycle, "full park buffer not refused");
      memory.release_fills();
      memory.hold_fills = 0;
      wait_quiet("park full");
      end_test("park_full");
    endtask

    // A miss whose victim's write-back is still unanswered
    task automatic test_victim_writeback();
      bank_item item;
      bank_item victim_read;
      line_t    victim;
      int       set;

      begin_test("victim_writeback");
      set = shape.sets > 5 ? 5 : 1;
      for (int w = 0; w < shape.ways; w++) write(accelerator(w), shape.line_of(set, 140 + w), 0,
                                                 random_chunk());
      wait_quiet("dirty set");

      memory.hold_writebacks = 1;
      send(item, accelerator(0), L2_READ, shape.line_of(set, 150), 0);
      wait_accepted(item);
      while (memory.writebacks.size() == 0 && cycle < item.accept_cycle + 200) step();
      model.check(memory.writebacks.size() == 1, cycle, "no write-back of a dirty victim");
      if (memory.writebacks.size() > 0) begin
        victim = memory.writebacks[0].line;
        send(victim_read, accelerator(1), L2_READ, victim, 0);
        wait_cycles(40);
        model.check(victim_read.answer_cycle < 0 && !memory.fill_pending(victim), cycle,
                    "victim read again before its write-back was answered");
      end
      memory.release_writebacks();
      wait_quiet("victim write-back");
      end_test("victim_writeback");
    endtask

    // Fill error: every request parked on the line gets a bus error
    task automatic test_fill_error();
      bank_item items[$];
      bank_item item;
      line_t    line;

      begin_test("fill_error");
      line                   = shape.line_of(2, 160);
      memory.error_next_fill = 1;
      send(item, accelerator(0), L2_READ, line, 0);
      items.push_back(item);
      send(item, core(0), L2_READ_LINE, line);
      items.push_back(item);
      send(item, accelerator(1), L2_FETCH_ADD, line, 8, 16'hffff, 128'd1);
      items.push_back(item);
      wait_quiet("failed fill");
      model.check(items[0].answer_status == L2_ST_BUS_ERR, cycle,
                  {"no bus error for ", items[0].describe()});
      model.check(memory.fill_errors == 1, cycle, "fill error not injected");
      send(item, core(0), L2_READ_LINE, line);
      wait_quiet("fill again");
      model.check(item.answer_status == L2_ST_OK, cycle, "line not filled after a failed fill");
      end_test("fill_error");
    endtask

    // Write-back error: the line's data are lost, memory keeps its old copy
    task automatic test_writeback_error();
      bank_item item;
      int       set;

      begin_test("writeback_error");
      set = shape.sets > 6 ? 6 : 0;
      for (int w = 0; w < shape.ways; w++) write(accelerator(w), shape.line_of(set, 170 + w), 1,
                                                 random_chunk());
      wait_quiet("dirty set");
      memory.error_next_wb = 1;
      send(item, accelerator(0), L2_READ, shape.line_of(set, 180), 0);
      wait_quiet("evict with error");
      model.check(memory.wb_errors == 1, cycle, "write-back error not injected");
      for (int w = 0; w < shape.ways; w++) read(accelerator(1), shape.line_of(set, 170 + w));
      wait_quiet("read back");
      end_test("writeback_error");
    endtask

    // A request parks on a tracker in the cycle in which the tracker ends
    task automatic test_park_at_end();
      bank_item item;
      line_t    victim;
      int       set;
      int       base;

      begin_test("park_at_end");
      set = shape.sets > 7 ? 7 : 1;

      // Atomic of an evicted line decided around its write-back's answer
      for (int offset = -5; offset <= -1; offset++) begin
        base = 300 + 16 * (offset + 5);
        for (int w = 0; w < shape.ways; w++) write(accelerator(w), shape.line_of(set, base + w), 0,
                                                   random_chunk());
        wait_quiet("dirty set");
        // Every line of the set is dirty, so the miss writes one back
        memory.hold_writebacks = 1;
        write(accelerator(0), shape.line_of(set, base + 15), 2, random_chunk());
        for (int waited = 0; waited < 200 && memory.writebacks.size() == 0; waited++) step();
        model.check(memory.writebacks.size() == 1, cycle, "no write-back of a dirty victim");
        if (memory.writebacks.size() == 0) begin
          memory.release_writebacks();
          break;
        end
        victim = memory.writebacks[0].line;
        wait_cycles(6);
        for (int t = -6; t <= 3; t++) begin
          if (t == 0) memory.release_writebacks();
          if (t == offset) send(item, core(0), L2_FETCH_ADD, victim, 8, 16'hffff, 128'd1, 1);
          step();
        end
        wait_quiet("atomic around a write-back answer");
      end

      // Miss decided around the end of a fill tracker, every tracker busy
      for (int offset = 0; offset <= 8; offset += 2) begin
        memory.hold_fills = 1;
        for (int t = 0; t < shape.trackers; t++) begin
          send(item, t % shape.num_ports, L2_READ, shape.line_of(t % shape.sets, 400 + 16 * offset + t), 0);
        end
        for (int waited = 0; waited < 200 && memory.fills.size() < shape.trackers; waited++) step();
        memory.beat_gap = 0;
        for (int t = 0; t <= 12; t++) begin
          if (t == 0) memory.release_oldest_fill();
          if (t == offset) begin
            void'(ingress.push(shape.num_ports - 1, L2_READ,
                               address(shape.line_of(set, 500 + offset), 0), 16'hffff, '0, 0, 0));
          end
          step();
        end
        memory.hold_fills = 0;
        memory.release_fills();
        memory.defaults();
        wait_quiet("miss around a tracker's end");
      end
      end_test("park_at_end");
    endtask

    // ========================================================================
    // Tests: walker
    // ========================================================================
    task automatic dirty_some_lines(ref line_t lines[$]);
      bank_item item;
      for (int set = 0; set < shape.sets && set < 4; set++) begin
        for (int w = 0; w < shape.ways; w++) begin
          line_t line;
          line = shape.line_of(set, 200 + w);
          lines.push_back(line);
          if (w % 3 == 0) send(item, core(w), L2_READ_LINE, line);
          else if (w % 3 == 1) write(accelerator(w), line, w % 4, random_chunk());
          else read(accelerator(w), line);
        end
      end
      wait_quiet("lines set up");
    endtask

    task automatic test_clean_all();
      line_t lines[$];
      int    fills;

      begin_test("clean_all");
      dirty_some_lines(lines);
      walk(L2_MAINT_CLEAN);
      model.cleaned(cycle);
      model.check(walker.writebacks == model.writebacks_seen, cycle,
                  "walker write-back results and write-backs differ");
      fills = model.fills_seen;
      foreach (lines[i]) read(accelerator(i), lines[i]);
      wait_quiet("reads after clean");
      model.check(model.fills_seen == fills, cycle, "a line missed after a clean-all");
      end_test("clean_all");
    endtask

    task automatic test_flush_all();
      line_t lines[$];
      int    fills;

      begin_test("flush_all");
      dirty_some_lines(lines);
      walk(L2_MAINT_FLUSH);
      model.flushed(cycle);
      fills = model.fills_seen;
      foreach (lines[i]) read(accelerator(i), lines[i]);
      wait_quiet("reads after flush");
      model.check(model.fills_seen == fills + lines.size(), cycle,
                  $sformatf("%0d of %0d lines missed after a flush-all", model.fills_seen - fills,
                            lines.size()));
      end_test("flush_all");
    endtask

    // ========================================================================
    // Tests: random
    // ========================================================================
    function void collide_pool(ref line_t pool[$]);
      add_lines(pool, 0, 0, 3);
      add_lines(pool, 1, 0, 2);
      if (shape.sets > 2) add_lines(pool, 2, 0, 1);
    endfunction

    task automatic test_random_collide();
      line_t pool[$];
      begin_test("random_collide");
      collide_pool(pool);
      random_traffic(random_cycles, pool, 25);
      wait_quiet("random collide");
      model.check(ingress.hazard_holds > 0 && responder.grants > 0, cycle,
                  "random traffic met no data hazard or no sharer");
      end_test("random_collide");
    endtask

    task automatic test_random_evict();
      line_t pool[$];
      begin_test("random_evict");
      add_lines(pool, shape.sets - 1, 0, shape.ways + 3);
      add_lines(pool, 0, 0, 2);
      memory.fill_error_percent = 3;
      memory.wb_error_percent   = 3;
      memory.error_next_fill    = 1;
      memory.error_next_wb      = 1;
      responder.ack_max         = 20;
      random_traffic(random_cycles, pool, 20);
      wait_quiet("random evict");
      model.check(model.writebacks_seen > 0 && memory.fill_errors > 0 && memory.wb_errors > 0 &&
                  model.bus_errors_seen > 0, cycle,
                  $sformatf("random evictions: %0d write-backs, %0d fill and %0d write-back errors",
                            model.writebacks_seen, memory.fill_errors, memory.wb_errors));
      end_test("random_evict");
    endtask

    task automatic test_random_walk();
      line_t pool[$];
      begin_test("random_walk");
      collide_pool(pool);
      add_lines(pool, shape.sets - 1, 10, shape.ways + 1);
      walker.start(L2_MAINT_FLUSH);
      random_traffic(random_cycles / 2, pool, 15);
      if (!walker.active) walker.start(L2_MAINT_CLEAN);
      random_traffic(random_cycles / 2, pool, 15);
      for (int guard = 0; guard < 20000 && walker.active; guard++) step();
      end_test("random_walk");
    endtask

    task automatic test_random_reset();
      line_t pool[$];
      begin_test("random_reset");
      collide_pool(pool);
      add_lines(pool, shape.sets - 1, 20, shape.ways + 1);
      reset_percent = 4;
      random_traffic(random_cycles, pool, 25);
      foreach (reset_until[p]) reset_until[p] = 0;
      end_test("random_reset");
    endtask

    // Block reset in mid-traffic, then a request in the first cycle after it
    task automatic test_block_reset();
      line_t    pool[$];
      bank_item item;

      begin_test("block_reset");
      collide_pool(pool);
      add_lines(pool, shape.sets - 1, 30, shape.ways + 1);
      random_traffic(random_cycles / 4, pool, 30);
      reset_bank();
      send(item, accelerator(0), L2_READ_LINE, pool[0]);
      wait_quiet("first request after the reset");
      model.check(item.accept_cycle >= 0 && item.answer_status == L2_ST_OK, cycle,
                  "first request after the block reset");
      random_traffic(random_cycles / 4, pool, 30);
      end_test("block_reset");
    endtask

    // ========================================================================
    // All tests
    // ========================================================================
    task automatic run_all();
      int unsigned seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      process::self().srandom(seed);
      $display("%sseed %0d", prefix, seed);
      test_latency();
      test_same_word_atomics();
      test_jl1();
      test_jl2();
      test_jl3();
      test_jl4();
      test_ways_reserved();
      test_trackers_busy();
      test_park_full();
      test_victim_writeback();
      test_fill_error();
      test_writeback_error();
      test_park_at_end();
      test_clean_all();
      test_flush_all();
      test_random_collide();
      test_random_evict();
      test_random_walk();
      test_random_reset();
      test_block_reset();
      $display("%s%0d cycles, %0d requests", prefix, cycle, model.next_id);
    endtask
  endclass

endpackage
