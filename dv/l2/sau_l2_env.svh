// ============================================================================
// sau_l2_env.svh
// Shared L2 testbench environment and cycle loop
// ============================================================================

// ============================================================================
// Register offsets
// ============================================================================
localparam logic [11:0] RegId          = 12'h000;
localparam logic [11:0] RegConfig      = 12'h004;
localparam logic [11:0] RegGeometry    = 12'h008;
localparam logic [11:0] RegMaintCmd    = 12'h010;
localparam logic [11:0] RegMaintStatus = 12'h014;
localparam logic [11:0] RegIrqStatus   = 12'h020;
localparam logic [11:0] RegIrqEnable   = 12'h024;
localparam logic [11:0] RegErrAddr     = 12'h030;
localparam logic [11:0] RegErrInfo     = 12'h034;
localparam logic [11:0] RegErrCount    = 12'h038;
localparam logic [11:0] RegBankBase    = 12'h100;
localparam logic [11:0] RegBankStride  = 12'h020;
localparam logic [11:0] RegHits        = 12'h000;
localparam logic [11:0] RegMisses      = 12'h004;
localparam logic [11:0] RegWritebacks  = 12'h008;
localparam logic [11:0] RegInvalidates = 12'h00C;
localparam logic [11:0] RegAtomics     = 12'h010;

class l2_env;

  virtual sau_l2_tb_if vif;

  l2_shared            sh;
  l2_scoreboard        sb;
  l2_model             model;
  l2_port              ports      [NumPorts];
  l2_drain             drains     [NumPorts];
  l2_axi               axi;
  l2_apb               apb;

  longint              cycle      = -1;
  longint              max_cycles = 100000;
  realtime             last_edge  = -1;
  realtime             period;
  realtime             fall_time  [NumPorts];
  bit                  fall_due   [NumPorts];
  bit                  finished;
  bit                  trace;
  event                cycle_done;

  // Resets
  int unsigned         block_reset_left = 4;
  int unsigned         port_reset_left  [NumPorts];
  bit                  rst_n_drive;
  logic [NumPorts-1:0] req_rst_n_drive = '1;
  bit                  last_rst_n;
  longint              block_reset_end  = -1;
  longint unsigned     block_resets;
  longint unsigned     port_resets;

  // Interrupt
  bit                  last_irq;
  logic [31:0]         irq_status_seen;

  function new(virtual sau_l2_tb_if vif);
    this.vif = vif;
    sh       = new();
    sb       = sh.sb;
    model    = sh.model;
    axi      = new(sh);
    apb      = new(sh);
    for (int p = 0; p < NumPorts; p++) begin
      ports[p]  = new(p, sh);
      drains[p] = new(p, sh, ports[p]);
    end
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    trace = $test$plusargs("TRACE");
  endfunction

  // ==========================================================================
  // Start and cycle loop
  // ==========================================================================
  // The block reset falls one time unit after start, so that the
  // asynchronous reset sees an edge in two-state simulation too.
  task start();
    vif.rst_n = 1'b1;
    #1;
    plan(0);
    drive_now();
    fork
      run();
    join_none
  endtask

  task run();
    forever begin
      @(vif.cb);
      tick();
    end
  endtask

  function void drive_now();
    vif.rst_n     = rst_n_drive;
    vif.req_rst_n = req_rst_n_drive;
    vif.req_valid = valid_vector();
    vif.req       = request_vector();
    vif.rsp_ready = ready_vector();
    vif.drain_req = drain_vector();
    vif.arready   = axi.arready_drive;
    vif.awready   = axi.awready_drive;
    vif.wready    = axi.wready_drive;
    vif.rvalid    = axi.rvalid_drive;
    vif.rid       = axi.rid_drive;
    vif.rdata     = axi.rdata_drive;
    vif.rresp     = axi.rresp_drive;
    vif.rlast     = axi.rlast_drive;
    vif.bvalid    = axi.bvalid_drive;
    vif.bid       = axi.bid_drive;
    vif.bresp     = axi.bresp_drive;
    vif.psel      = apb.psel;
    vif.penable   = apb.penable;
    vif.pwrite    = apb.pwrite;
    vif.paddr     = apb.paddr;
    vif.pwdata    = apb.pwdata;
    vif.pstrb     = 4'hf;
    vif.pprot     = 3'd0;
  endfunction

  function logic [NumPorts-1:0] valid_vector();
    logic [NumPorts-1:0] value;
    foreach (ports[p]) value[p] = ports[p].valid_drive;
    return value;
  endfunction

  function sau_l2_req_t [NumPorts-1:0] request_vector();
    sau_l2_req_t [NumPorts-1:0] value;
    foreach (ports[p]) begin
      l2_item item = ports[p].current;
      if (item == null) begin
        value[p] = '0;
      end else begin
        value[p].op     = sau_l2_op_e'(item.op);
        value[p].tag    = item.tag;
        value[p].addr   = item.addr;
        value[p].size64 = item.size64;
        value[p].mask   = item.mask;
        value[p].data   = item.data;
        value[p].keep   = item.keep;
      end
    end
    return value;
  endfunction

  function logic [NumPorts-1:0] ready_vector();
    logic [NumPorts-1:0] value;
    foreach (ports[p]) value[p] = ports[p].ready_drive;
    return value;
  endfunction

  function logic [NumPorts-1:0] drain_vector();
    logic [NumPorts-1:0] value;
    foreach (drains[p]) value[p] = drains[p].level;
    return value;
  endfunction

  task tick();
    l2_port_sample_t s;
    l2_axi_sample_t  a;

    // Sample
    s.rst_n     = vif.cb.rst_n === 1'b1;
    s.req_rst_n = vif.cb.req_rst_n;
    s.req_valid = vif.cb.req_valid;
    s.req_ready = vif.cb.req_ready;
    s.rsp_valid = vif.cb.rsp_valid;
    s.rsp_ready = vif.cb.rsp_ready;
    s.drain_req = vif.cb.drain_req;
    s.drain_ack = vif.cb.drain_ack;
    for (int p = 0; p < NumPorts; p++) begin
      s.req[p] = vif.cb.req[p];
      s.rsp[p] = vif.cb.rsp[p];
    end
    s.irq     = vif.cb.irq;
    s.prdata  = vif.cb.prdata;
    s.pready  = vif.cb.pready;
    s.pslverr = vif.cb.pslverr;
    a.awid    = vif.cb.awid;
    a.awaddr  = vif.cb.awaddr;
    a.awlen   = vif.cb.awlen;
    a.awsize  = vif.cb.awsize;
    a.awburst = vif.cb.awburst;
    a.awlock  = vif.cb.awlock;
    a.awcache = vif.cb.awcache;
    a.awprot  = vif.cb.awprot;
    a.awqos   = vif.cb.awqos;
    a.awvalid = vif.cb.awvalid;
    a.awready = vif.cb.awready;
    a.wdata   = vif.cb.wdata;
    a.wstrb   = vif.cb.wstrb;
    a.wlast   = vif.cb.wlast;
    a.wvalid  = vif.cb.wvalid;
    a.wready  = vif.cb.wready;
    a.bvalid  = vif.cb.bvalid;
    a.bready  = vif.cb.bready;
    a.arid    = vif.cb.arid;
    a.araddr  = vif.cb.araddr;
    a.arlen   = vif.cb.arlen;
    a.arsize  = vif.cb.arsize;
    a.arburst = vif.cb.arburst;
    a.arlock  = vif.cb.arlock;
    a.arcache = vif.cb.arcache;
    a.arprot  = vif.cb.arprot;
    a.arqos   = vif.cb.arqos;
    a.arvalid = vif.cb.arvalid;
    a.arready = vif.cb.arready;
    a.rvalid  = vif.cb.rvalid;
    a.rready  = vif.cb.rready;

    cycle++;
    sh.cycle    = cycle;
    check_falls(s);
    if (last_edge >= 0) period = $realtime - last_edge;
    last_edge   = $realtime;
    model.now   = cycle;
    if (trace) print_trace(s, a);

    if (!s.rst_n) begin
      if (last_rst_n || cycle == 0) enter_block_reset();
      sh.check(s.req_ready === '0, "req_ready_o high in the block reset");
      sh.check(a.arvalid !== 1'b1 && a.awvalid !== 1'b1 && a.wvalid !== 1'b1,
               "AXI valid high in the block reset");
    end else begin
      if (!last_rst_n) block_reset_end = cycle;
      axi.observe(cycle, a);
      foreach (ports[p]) ports[p].observe(cycle, s);
      foreach (drains[p]) drains[p].observe(cycle, s);
      apb.observe(cycle, s);
      check_irq(s);
    end
    last_rst_n = s.rst_n;

    if (cycle % 256 == 0) housekeeping();

    // Plan and drive the next cycle
    plan(cycle + 1);
    vif.cb.rst_n     <= rst_n_drive;
    vif.cb.req_rst_n <= req_rst_n_drive;
    vif.cb.req_valid <= valid_vector();
    vif.cb.req       <= request_vector();
    vif.cb.rsp_ready <= ready_vector();
    vif.cb.drain_req <= drain_vector();
    vif.cb.arready   <= axi.arready_drive;
    vif.cb.awready   <= axi.awready_drive;
    vif.cb.wready    <= axi.wready_drive;
    vif.cb.rvalid    <= axi.rvalid_drive;
    vif.cb.rid       <= axi.rid_drive;
    vif.cb.rdata     <= axi.rdata_drive;
    vif.cb.rresp     <= axi.rresp_drive;
    vif.cb.rlast     <= axi.rlast_drive;
    vif.cb.bvalid    <= axi.bvalid_drive;
    vif.cb.bid       <= axi.bid_drive;
    vif.cb.bresp     <= axi.bresp_drive;
    vif.cb.psel      <= apb.psel;
    vif.cb.penable   <= apb.penable;
    vif.cb.pwrite    <= apb.pwrite;
    vif.cb.paddr     <= apb.paddr;
    vif.cb.pwdata    <= apb.pwdata;
    vif.cb.pstrb     <= 4'hf;
    vif.cb.pprot     <= 3'($urandom());
    foreach (drains[p]) if (drains[p].fall_between) drop_between_edges(p);

    ->cycle_done;

    if (cycle >= max_cycles) begin
      sb.fail($sformatf("cycle %0d watchdog: test still running after %0d cycles", cycle, max_cycles));
      finished = 1;
    end
    if (sb.stop_requested && !finished) begin
      $display("cycle %0d: stopping after %0d mismatches", cycle, sb.failed);
      finished = 1;
    end
    if (finished) begin
      report();
      $finish;
    end
  endtask

  // The L2 captures the drain request in one register before any use, so
  // the request may fall part way through a cycle. It falls at 40 % of the
  // period, well clear of the drive point and of the next edge.
  task drop_between_edges(int unsigned port);
    realtime offset = period * 0.4;
    fall_due[port] = 1;
    fork
      begin
        #(offset);
        vif.drain_req[port] = 1'b0;
        fall_time[port] = $realtime;
      end
    join_none
  endtask

  // Each such fall must lie between the two edges of its cycle
  function void check_falls(l2_port_sample_t s);
    foreach (fall_due[p]) begin
      if (!fall_due[p]) continue;
      sh.check(s.drain_req[p] === 1'b0 && fall_time[p] > last_edge && fall_time[p] < $realtime,
               $sformatf("port %0d: drain request at the edge %b, dropped at %0t, not between %0t and %0t", p,
                         s.drain_req[p], fall_time[p], last_edge, $realtime));
      fall_due[p] = 0;
    end
  endfunction

  function void enter_block_reset();
    foreach (ports[p]) ports[p].block_reset();
    foreach (drains[p]) drains[p].block_reset();
    axi.block_reset();
    apb.block_reset();
    model.block_reset();
    sh.bus_errors.delete();
    sh.irq_enable = '0;
    if (cycle > 0) sh.counters_exact = 0;
  endfunction

  // The interrupt is driven from a register, so an enable written in cycle
  // c can show in c + 1
  function void check_irq(l2_port_sample_t s);
    if (s.irq !== 1'b0 && s.irq !== 1'b1) sh.fail("irq_o unknown");
    if (sh.irq_enable == '0 && cycle > sh.irq_enable_cycle + 1)
      sh.check(s.irq !== 1'b1, "irq_o high with every interrupt disabled");
    last_irq = s.irq === 1'b1;
  endfunction

  function void housekeeping();
    longint oldest = cycle;
    foreach (ports[p]) begin
      foreach (ports[p].outstanding[t]) begin
        if (ports[p].outstanding[t].hs < oldest) oldest = ports[p].outstanding[t].hs;
      end
      drains[p].prune(cycle);
    end
    model.prune(oldest);
  endfunction

  // ==========================================================================
  // Planning
  // ==========================================================================
  function void plan(longint next_cycle);
    bit block_in_reset;
    if (block_reset_left > 0) begin
      block_reset_left--;
      rst_n_drive = 0;
    end else begin
      rst_n_drive = 1;
    end
    block_in_reset = !rst_n_drive;
    for (int p = 0; p < NumPorts; p++) begin
      if (port_reset_left[p] > 0) begin
        port_reset_left[p]--;
        req_rst_n_drive[p] = 0;
      end else begin
        req_rst_n_drive[p] = 1;
      end
    end
    foreach (ports[p]) ports[p].plan(next_cycle, block_in_reset);
    foreach (drains[p]) drains[p].plan(next_cycle, block_in_reset);
    axi.plan(next_cycle);
    apb.plan();
  endfunction

  // ==========================================================================
  // Trace
  // ==========================================================================
  function void print_trace(l2_port_sample_t s, l2_axi_sample_t a);
    for (int p = 0; p < NumPorts; p++) begin
      if (s.req_valid[p] === 1'b1)
        $display("%0d: port %0d %s tag %0d %s 0x%08h mask 0x%04h keep %b data 0x%032h", cycle, p,
                 s.req_ready[p] === 1'b1 ? "take" : "hold", s.req[p].tag, op_name(s.req[p].op),
                 s.req[p].addr, s.req[p].mask, s.req[p].keep, s.req[p].data);
      if (s.rsp_valid[p] === 1'b1)
        $display("%0d: port %0d %s kind %0d tag %0d status %0d last %b line 0x%07h data 0x%032h", cycle,
                 p, s.rsp_ready[p] === 1'b1 ? "rsp" : "rsp held", s.rsp[p].kind, s.rsp[p].tag,
                 s.rsp[p].status, s.rsp[p].last, s.rsp[p].line, s.rsp[p].data);
      if (s.drain_ack[p] === 1'b1) $display("%0d: port %0d drain ack", cycle, p);
      if (s.drain_req[p] === 1'b1 && drains[p].rise == cycle) $display("%0d: port %0d drain rise", cycle, p);
      if (s.req_rst_n[p] !== 1'b1) $display("%0d: port %0d in reset", cycle, p);
    end
    if (a.arvalid === 1'b1 && a.arready)
      $display("%0d: AR id 0x%02h 0x%08h", cycle, a.arid, a.araddr);
    if (a.awvalid === 1'b1 && a.awready)
      $display("%0d: AW id 0x%02h 0x%08h", cycle, a.awid, a.awaddr);
    if (axi.rvalid_drive) $display("%0d: R id 0x%02h resp %0d", cycle, axi.rid_drive, axi.rresp_drive);
    if (axi.bvalid_drive) $display("%0d: B id 0x%02h resp %0d", cycle, axi.bid_drive, axi.bresp_drive);
  endfunction

  // ==========================================================================
  // Report
  // ==========================================================================
  function void report();
    longint unsigned issued = 0;
    longint unsigned answered = 0;
    longint unsigned hits = 0;
    longint unsigned fills = 0;
    longint unsigned invalidations = 0;
    longint unsigned dropped = 0;
    longint unsigned acks = 0;
    longint unsigned low_acks = 0;
    longint unsigned abandons = 0;
    longint unsigned bounded = 0;
    foreach (drains[p]) begin
      drains[p].settle(1);
      bounded += drains[p].bounds_checked;
    end
    foreach (ports[p]) begin
      issued += ports[p].issued;
      answered += ports[p].answered;
      hits += ports[p].l1_hits;
      fills += ports[p].fills;
      invalidations += ports[p].invalidations;
      dropped += ports[p].dropped_fills;
      acks += drains[p].acks;
      low_acks += drains[p].low_acks;
      abandons += drains[p].abandons;
    end
    $display("cycle %0d: %0d requests, %0d answered, %0d L1 fills, %0d L1 hits checked, %0d invalidations",
             cycle, issued, answered, fills, hits, invalidations);
    $display("L1: %0d fills dropped after a write to the pending line", dropped);
    $display("memory port: %0d reads, %0d writes, %0d bus errors", axi.ar_count.sum(), axi.aw_count.sum(),
             axi.error_count);
    $display("drains: %0d acknowledged (%0d after the request fell), %0d abandoned, %0d flip bounds checked", acks,
             low_acks, abandons, bounded);
    $display("model: %0d values checked, %0d bytes, %0d atomics chained", model.checked_reads,
             model.checked_bytes, model.chained_atomics);
    sb.report();
  endfunction

  // ==========================================================================
  // Helpers for tests
  // ==========================================================================
  task wait_cycles(int unsigned count);
    repeat (count) @(cycle_done);
  endtask

  function bit idle();
    foreach (ports[p]) if (!ports[p].idle()) return 0;
    foreach (drains[p]) if (drains[p].waiting) return 0;
    return axi.idle() && apb.idle();
  endfunction

endclass
