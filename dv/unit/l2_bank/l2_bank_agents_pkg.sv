// ============================================================================
// l2_bank_agents_pkg.sv
// Neighbour agents of one L2 bank
// ============================================================================
package l2_bank_agents_pkg;

  import sau_l2_pkg::*;
  import l2_bank_model_pkg::*;

  function automatic int chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // ==========================================================================
  // Ingress: port queues, round robin, hazard hold
  // ==========================================================================
  class ingress_agent;
    bank_shape       shape;
    bank_model       model;
    bank_item        pending    [MaxPorts][$];
    bit              tag_busy   [MaxPorts][MaxTags];
    bit [1:0]        reset_epoch[MaxPorts];
    bit              drain_epoch[MaxPorts];
    bit              in_reset   [MaxPorts];
    int              next_port;
    bank_item        offer;
    int              hazard_holds;
    int              accepts;
    int              refused_cycles;
    // Stores admitted, whose compare stage must raise the hazard
    int              store_cycle[$];
    line_t           store_line [$];

    function new(bank_shape shape, bank_model model);
      this.shape = shape;
      this.model = model;
      clear();
    endfunction

    function void clear();
      foreach (pending[p]) begin
        pending[p].delete();
        for (int t = 0; t < MaxTags; t++) tag_busy[p][t] = 0;
        in_reset[p]    = 0;
        drain_epoch[p] = 0;
      end
      next_port      = 0;
      offer          = null;
      hazard_holds   = 0;
      accepts        = 0;
      refused_cycles = 0;
      store_cycle.delete();
      store_line.delete();
    endfunction

    function int free_tag(int port);
      for (int t = 0; t < (1 << shape.tag_bits); t++) begin
        if (!tag_busy[port][t]) return t;
      end
      return -1;
    endfunction

    function bit can_push(int port);
      return !in_reset[port] && pending[port].size() < shape.queue_depth && free_tag(port) >= 0;
    endfunction

    function sau_l2_status_e status_of(sau_l2_breq_t req);
      if (!l2_is_known(req.op)) return L2_ST_BAD_OP;
      if (l2_is_atomic(req.op)) begin
        if (req.size64 ? (req.addr[2:0] != 0) : (req.addr[1:0] != 0)) return L2_ST_MISALIGNED;
        return L2_ST_OK;
      end
      if ((req.op == L2_READ || req.op == L2_WRITE) && req.mask == '0) return L2_ST_EMPTY_MASK;
      return L2_ST_OK;
    endfunction

    // Queues a request of one port; null when the port has no tag or room
    function bank_item push(int port, bit [4:0] op, bit [31:0] addr, bit [15:0] mask,
                            bit [127:0] data, bit size64, bit keep);
      sau_l2_breq_t req;
      bank_item     item;
      int           tag;

      if (!can_push(port)) return null;
      tag                   = free_tag(port);
      tag_busy[port][tag]   = 1;
      req                   = '0;
      req.port              = PortW'(port);
      req.tag               = L2TagW'(tag);
      req.op                = sau_l2_op_e'(op);
      req.addr              = addr;
      req.size64            = size64;
      req.mask              = mask;
      req.data              = data;
      req.keep              = keep;
      req.drain_epoch       = drain_epoch[port];
      req.reset_epoch       = reset_epoch[port];
      req.status            = status_of(req);
      item                  = new(model.next_id++, req);
      pending[port].push_back(item);
      return item;
    endfunction

    function void answered(int port, int tag);
      tag_busy[port][tag] = 0;
    endfunction

    // First cycle of a port reset: queue discarded, epoch advanced
    function void reset_port(int port);
      for (int i = 0; i < pending[port].size(); i++) tag_busy[port][pending[port][i].req.tag] = 0;
      pending[port].delete();
      in_reset[port]    = 1;
      reset_epoch[port] = reset_epoch[port] + 1;
    endfunction

    // A candidate of another line in the pair of a store two stages ahead waits
    function bit held(bank_item item, sau_l2_hazard_t hazard);
      return hazard.valid && item.is_ok() && (shape.pair_of(item.line) == hazard.pair) &&
             (item.line != line_t'(hazard.line));
    endfunction

    function void drive(virtual l2_bank_if vif);
      offer = null;
      for (int i = 0; i < shape.num_ports; i++) begin
        int port;
        port = (next_port + i) % shape.num_ports;
        if (in_reset[port] || pending[port].size() == 0) continue;
        if (held(pending[port][0], vif.hazard)) begin
          hazard_holds++;
          continue;
        end
        offer = pending[port][0];
        break;
      end
      vif.new_valid = offer != null;
      vif.new_req   = (offer != null) ? offer.req : '0;
    endfunction

    function void sample(virtual l2_bank_if vif, int cycle);
      if (!vif.new_accept) refused_cycles++;
      if (offer == null || !vif.new_accept) return;
      void'(pending[offer.req.port].pop_front());
      model.accept(offer, cycle);
      accepts++;
      next_port = (offer.req.port + 1) % shape.num_ports;
      if (offer.is_ok() && l2_is_store(offer.req.op)) begin
        store_cycle.push_back(cycle + 2);
        store_line.push_back(offer.line);
      end
    endfunction

    // The compare stage of an admitted store drives the hazard
    function void check_hazard(virtual l2_bank_if vif, int cycle);
      while (store_cycle.size() > 0 && store_cycle[0] <= cycle) begin
        line_t line;
        line = store_line.pop_front();
        void'(store_cycle.pop_front());
        model.check(vif.hazard.valid && line_t'(vif.hazard.line) == line &&
                    vif.hazard.pair == shape.pair_of(line), cycle,
                    $sformatf("no hazard for the store of line %h in its compare stage", line));
      end
    endfunction

    function int queued();
      int total;
      total = 0;
      foreach (pending[p]) total += pending[p].size();
      return total;
    endfunction
  endclass

  // ==========================================================================
  // Response unit: invalidation slots and their acknowledgments
  // ==========================================================================
  class response_agent;
    bank_shape       shape;
    bank_model       model;
    bit              busy     [MaxPorts];
    line_t           line     [MaxPorts];
    bit [TrackerW-1:0] tracker[MaxPorts];
    int              ack_at   [MaxPorts];
    int              other_until[MaxPorts];
    bit              in_reset [MaxPorts];
    int              ack_max;
    int              other_percent;
    bit              hold_acks;
    int              grants;
    int              last_ack_cycle;

    function new(bank_shape shape, bank_model model);
      this.shape = shape;
      this.model = model;
      ack_max       = 8;
      other_percent = 5;
      clear();
    endfunction

    function void clear();
      foreach (busy[p]) begin
        busy[p]        = 0;
        ack_at[p]      = 0;
        other_until[p] = 0;
        in_reset[p]    = 0;
      end
      hold_acks      = 0;
      grants         = 0;
      last_ack_cycle = -1;
    endfunction

    // A port in reset drops its invalidation at once
    function void reset_port(int port, int cycle);
      in_reset[port] = 1;
      if (busy[port]) ack_at[port] = cycle;
    endfunction

    function void drive_acks(virtual l2_bank_if vif, int cycle);
      for (int p = 0; p < MaxPorts; p++) begin
        vif.inv_ack[p] = '0;
        if (busy[p] && cycle >= ack_at[p] && (!hold_acks || in_reset[p])) begin
          vif.inv_ack[p].valid   = 1'b1;
          vif.inv_ack[p].tracker = tracker[p];
          last_ack_cycle         = cycle;
        end
      end
    endfunction

    // A port in reset may drop an invalidation in the cycle of its grant
    function void drive_grants(virtual l2_bank_if vif, int cycle);
      for (int p = 0; p < MaxPorts; p++) begin
        vif.inv_grant[p] = (p < shape.num_ports) && vif.inv[p].valid && !busy[p] &&
                           cycle >= other_until[p];
        if (vif.inv_grant[p] && in_reset[p] && chance(50)) begin
          vif.inv_ack[p].valid   = 1'b1;
          vif.inv_ack[p].tracker = vif.inv[p].tracker;
          last_ack_cycle         = cycle;
        end
      end
    endfunction

    function void sample(virtual l2_bank_if vif, int cycle);
      for (int p = 0; p < MaxPorts; p++) begin
        if (p >= shape.num_ports) begin
          model.check(!vif.inv[p].valid, cycle, "invalidation on a port the bank lacks");
          continue;
        end
        if (vif.inv_grant[p]) begin
          model.invalidation_granted(p, line_t'(vif.inv[p].line), cycle);
          model.check(vif.inv[p].tracker < shape.trackers, cycle, "invalidation tracker range");
          grants++;
          busy[p]    = 1;
          line[p]    = vif.inv[p].line;
          tracker[p] = vif.inv[p].tracker;
          ack_at[p]  = in_reset[p] ? cycle + 1 : cycle + 1 + $urandom_range(0, ack_max);
        end else if (!busy[p] && chance(other_percent)) begin
          // Another bank's invalidation takes the slot for a while
          other_until[p] = cycle + 1 + $urandom_range(0, 5);
        end
        if (vif.inv_ack[p].valid) begin
          model.check(busy[p] && vif.inv_ack[p].tracker == tracker[p], cycle,
                      "acknowledgment without its invalidation");
          model.invalidation_gone(p, line[p], cycle);
          busy[p] = 0;
        end
      end
    endfunction

    function bit idle();
      foreach (busy[p]) if (busy[p]) return 0;
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // Memory port: fills and write-backs
  // ==========================================================================
  class fill_entry;
    line_t line;
    int    tracker;
    int    request_cycle;
    int    beat;
    int    due;
    int    error_beat;
    bit    held;
  endclass

  class writeback_entry;
    line_t      line;
    line_data_t data;
    int         tracker;
    int         due;
    bit         error;
    bit         held;
  endclass

  class memory_agent;
    bank_shape       shape;
    bank_model       model;
    fill_entry       fills[$];
    writeback_entry  writebacks[$];
    int              ready_percent;
    int              first_delay;
    int              beat_gap;
    int              wb_delay;
    int              fill_error_percent;
    int              wb_error_percent;
    int              bus_error_window;
    bit              hold_fills;
    bit              hold_writebacks;
    bit              error_next_fill;
    bit              error_next_wb;
    int              fill_errors;
    int              wb_errors;
    int              last_fill_cycle;
    int              last_beat_cycle;
    int              last_wb_done_cycle;
    fill_entry       beat_now;
    writeback_entry  done_now;

    function new(bank_shape shape, bank_model model);
      this.shape       = shape;
      this.model       = model;
      bus_error_window = 8 + 2 * shape.trackers;
      defaults();
      clear();
    endfunction

    function void defaults();
      ready_percent      = 70;
      first_delay        = 3;
      beat_gap           = 4;
      wb_delay           = 16;
      fill_error_percent = 0;
      wb_error_percent   = 0;
    endfunction

    function void clear();
      fills.delete();
      writebacks.delete();
      hold_fills         = 0;
      hold_writebacks    = 0;
      error_next_fill    = 0;
      error_next_wb      = 0;
      fill_errors        = 0;
      wb_errors          = 0;
      last_fill_cycle    = -1;
      last_beat_cycle    = -1;
      last_wb_done_cycle = -1;
      beat_now           = null;
      done_now           = null;
    endfunction

    function void release_fills();
      hold_fills = 0;
      foreach (fills[i]) fills[i].held = 0;
    endfunction

    function void release_oldest_fill();
      foreach (fills[i]) begin
        if (fills[i].held) begin
          fills[i].held = 0;
          return;
        end
      end
    endfunction

    function void release_writebacks();
      hold_writebacks = 0;
      foreach (writebacks[i]) writebacks[i].held = 0;
    endfunction

    function void drive(virtual l2_bank_if vif, int cycle);
      int ready[$];

      vif.fill_req_ready = chance(ready_percent);

      // One R beat a cycle, from any tracker whose beat is due
      beat_now      = null;
      vif.fill_beat = '0;
      foreach (fills[i]) if (!fills[i].held && fills[i].due <= cycle) ready.push_back(i);
      if (ready.size() > 0) begin
        line_data_t data;
        beat_now                = fills[ready[$urandom_range(0, ready.size() - 1)]];
        data                    = model.memory_line(beat_now.line);
        vif.fill_beat.valid     = 1'b1;
        vif.fill_beat.tracker   = TrackerW'(beat_now.tracker);
        vif.fill_beat.beat      = 2'(beat_now.beat);
        vif.fill_beat.error     = beat_now.beat == beat_now.error_beat;
        vif.fill_beat.data      = data[beat_now.beat*ChunkW+:ChunkW];
      end

      // One B a cycle
      ready.delete();
      done_now    = null;
      vif.wb_done = '0;
      foreach (writebacks[i]) begin
        if (!writebacks[i].held && writebacks[i].due <= cycle) ready.push_back(i);
      end
      if (ready.size() > 0) begin
        done_now            = writebacks[ready[$urandom_range(0, ready.size() - 1)]];
        vif.wb_done.valid   = 1'b1;
        vif.wb_done.tracker = TrackerW'(done_now.tracker);
        vif.wb_done.error   = done_now.error;
      end
    endfunction

    function void sample_writeback(virtual l2_bank_if vif, int cycle);
      writeback_entry entry;
      if (!vif.wb.valid) return;
      model.writeback_pushed(vif.wb, cycle);
      model.check(writebacks.size() < shape.wb_buffers, cycle,
                  "write-back pushed with every buffer taken");
      model.check(vif.wb.tracker < shape.trackers, cycle, "write-back tracker range");
      foreach (writebacks[i]) begin
        model.check(writebacks[i].tracker != vif.wb.tracker, cycle,
                    "write-back tracker already has one in flight");
      end
      entry         = new();
      entry.line    = vif.wb.line;
      entry.data    = vif.wb.data;
      entry.tracker = vif.wb.tracker;
      entry.due     = cycle + 6 + $urandom_range(0, wb_delay);
      entry.error   = error_next_wb || chance(wb_error_percent);
      entry.held    = hold_writebacks;
      error_next_wb = 0;
      writebacks.push_back(entry);
    endfunction

    function void sample_fill_request(virtual l2_bank_if vif, int cycle);
      fill_entry entry;
      if (!(vif.fill_req.valid && vif.fill_req_ready)) return;
      model.fill_requested(line_t'(vif.fill_req.line), cycle);
      model.check(vif.fill_req.tracker < shape.trackers, cycle, "fill tracker range");
      foreach (fills[i]) begin
        model.check(fills[i].tracker != vif.fill_req.tracker, cycle,
                    "fill tracker already has a read in flight");
      end
      entry               = new();
      entry.line          = vif.fill_req.line;
      entry.tracker       = vif.fill_req.tracker;
      entry.request_cycle = cycle;
      entry.beat          = 0;
      entry.due           = cycle + first_delay + $urandom_range(0, beat_gap);
      entry.error_beat    = (error_next_fill || chance(fill_error_percent)) ?
                            $urandom_range(0, 3) : -1;
      entry.held          = hold_fills;
      error_next_fill     = 0;
      last_fill_cycle     = cycle;
      fills.push_back(entry);
    endfunction

    function void sample_beats(int cycle);
      if (beat_now != null) begin
        beat_now.beat++;
        beat_now.due = cycle + 1 + $urandom_range(0, beat_gap);
        if (beat_now.beat == BeatsPerLine) begin
          model.fill_returned(beat_now.line, beat_now.error_beat >= 0, beat_now.request_cycle,
                              bus_error_window, cycle);
          if (beat_now.error_beat >= 0) fill_errors++;
          last_beat_cycle = cycle;
          foreach (fills[i]) begin
            if (fills[i] == beat_now) begin
              fills.delete(i);
              break;
            end
          end
        end
      end
      if (done_now != null) begin
        model.writeback_answered(done_now.line, done_now.data, done_now.error, cycle);
        if (done_now.error) wb_errors++;
        last_wb_done_cycle = cycle;
        foreach (writebacks[i]) begin
          if (writebacks[i] == done_now) begin
            writebacks.delete(i);
            break;
          end
        end
      end
    endfunction

    function bit fill_pending(line_t line);
      foreach (fills[i]) if (fills[i].line == line) return 1;
      return 0;
    endfunction

    function bit idle();
      return fills.size() == 0 && writebacks.size() == 0;
    endfunction
  endclass

  // ==========================================================================
  // Maintenance walker
  // ==========================================================================
  class walk_step;
    int index;
    int cycle;
    bit ignore;
  endclass

  class walker_agent;
    bank_shape       shape;
    bank_model       model;
    bit              active;
    sau_l2_maint_e   kind;
    int              index;
    int              total;
    int              quiet;
    walk_step        steps[$];
    int              writebacks;
    int              retries;

    function new(bank_shape shape, bank_model model);
      this.shape = shape;
      this.model = model;
      clear();
    endfunction

    function void clear();
      active     = 0;
      index      = 0;
      total      = 0;
      quiet      = 0;
      writebacks = 0;
      retries    = 0;
      steps.delete();
    endfunction

    function void start(sau_l2_maint_e kind);
      clear();
      this.kind = kind;
      active    = 1;
      total     = shape.sets * shape.ways;
    endfunction

    function void drive(virtual l2_bank_if vif);
      vif.walk = '0;
      if (active && index < total) begin
        vif.walk.valid = 1'b1;
        vif.walk.kind  = kind;
        vif.walk.set   = 6'(index / shape.ways);
        vif.walk.way   = 3'(index % shape.ways);
      end
    endfunction

    function void sample(virtual l2_bank_if vif, int cycle);
      if (vif.walk.valid && vif.walk_ready) begin
        walk_step step;
        step       = new();
        step.index = index;
        step.cycle = cycle;
        step.ignore = 0;
        steps.push_back(step);
        index++;
      end

      if (vif.walk_result.valid) begin
        if (steps.size() == 0) begin
          model.check(0, cycle, "walker result without a step");
        end else begin
          walk_step step;
          step = steps.pop_front();
          model.check(cycle == step.cycle + 3, cycle,
                      $sformatf("walker result %0d cycles after its step", cycle - step.cycle));
          // An ignored step may still have written its line back
          if (!step.ignore && vif.walk_result.retry) begin
            retries++;
            index = step.index;
            foreach (steps[i]) steps[i].ignore = 1;
          end else if (vif.walk_result.writeback) begin
            writebacks++;
          end
        end
      end
      if (steps.size() > 0 && cycle > steps[0].cycle + 3) begin
        model.check(0, cycle, "walker step without a result");
        void'(steps.pop_front());
      end

      // Done once every step has passed and the step trackers have ended
      if (active && index == total && steps.size() == 0) begin
        quiet = vif.walk_busy ? 0 : quiet + 1;
        if (quiet >= 2) active = 0;
      end
    endfunction
  endclass

endpackage
