// ============================================================================
// tb_fabric_if.sv
// Fabric channel interface testbench with a core stand-in
// ============================================================================
module tb_fabric_if;
  import sau_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam sau_cfg_t Cfg = SauFabricCfg;
  localparam int NumReq = Cfg.num_req;
  localparam int NumBanks = Cfg.num_lock_banks;
  localparam int Depth = Cfg.fabric_table_depth;
  localparam int NumCand = Depth + NumBanks;
  localparam int QueueDepth = Cfg.port_queue_depth;
  localparam int Latency = 4;
  localparam int HalfPeriod = 5;
  localparam int DrainLimit = 20000;
  localparam int MaxShown = 30;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                        clk;
  logic                        rst_n;
  logic         [  NumReq-1:0] req_rst_n;
  logic                        fab_req_valid;
  logic                        fab_req_ready;
  sau_fab_req_t                fab_req;
  logic                        fab_rsp_valid;
  logic                        fab_rsp_ready;
  sau_fab_rsp_t                fab_rsp;
  logic         [  NumReq-1:0] port_valid;
  logic         [  NumReq-1:0] port_ready;
  sau_req_t     [  NumReq-1:0] port_req;
  logic         [  NumReq-1:0] port_rsp_valid;
  sau_rsp_t     [  NumReq-1:0] port_rsp;
  sau_grant_t   [NumBanks-1:0] grant;
  logic         [NumBanks-1:0] advance_hold;

  sau_fabric_if #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .req_rst_ni      (req_rst_n),
    .fab_req_valid_i (fab_req_valid),
    .fab_req_ready_o (fab_req_ready),
    .fab_req_i       (fab_req),
    .fab_rsp_valid_o (fab_rsp_valid),
    .fab_rsp_ready_i (fab_rsp_ready),
    .fab_rsp_o       (fab_rsp),
    .port_valid_o    (port_valid),
    .port_ready_i    (port_ready),
    .port_req_o      (port_req),
    .port_rsp_valid_i(port_rsp_valid),
    .port_rsp_i      (port_rsp),
    .grant_i         (grant),
    .advance_hold_o  (advance_hold)
  );

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // ==========================================================================
  // Test knobs
  // ==========================================================================
  typedef enum int {
    STALL_NONE,
    STALL_RANDOM,
    STALL_LONG
  } stall_e;

  typedef struct {
    string  name;
    int     cycles;
    int     req_pct;
    int     take_pct;
    int     cancel_pct;
    int     accept_pct;
    bit     skewed_accept;
    stall_e stall;
    int     stall_pct;
    int     reset_pct;
    bit     targeted_reset;
    int     num_tags;
    int     num_sources;
    int     grant_delay_max;
    int     slow_grant_pct;
    int     lock_space;
    int     ticket_space;
  } knobs_t;

  knobs_t knobs;
  bit     generating;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  typedef struct {
    longint   serial;
    int       source;
    int       tag;
    sau_req_t req;
  } req_rec_t;

  typedef struct {
    req_rec_t rec;
    longint   due;
    int       take_id;
    sau_rsp_t rsp;
  } flight_t;

  typedef struct {
    int     source;
    int     lock;
    int     ticket;
    longint rsp_cycle;
    longint grant_cycle;
    bit     dead;
  } take_t;

  typedef struct {
    int     take_id;
    longint earliest;
  } job_t;

  // Transfer expected on the response channel
  typedef struct {
    longint       uid;
    bit           is_msg;
    int           source;
    int           tag;
    logic [3:0]   status;
    logic [63:0]  data;
    longint from;
    longint       hs_mark;
    longint       serial;
    int           bank;
    bit           survived_reset;
  } item_t;

  longint       cyc;
  bit           running;
  bit           in_reset       [  NumReq];
  bit           in_reset_next  [  NumReq];
  req_rec_t     chan_q         [  NumReq] [$];
  req_rec_t     port_q         [  NumReq] [$];
  flight_t      flights        [  NumReq] [$];
  int           occ            [  NumReq];
  int           wait_take      [  NumReq];
  int           reset_left     [  NumReq];

  take_t        takes          [int];
  int           next_take;
  job_t         bank_jobs      [NumBanks] [$];
  longint       bank_free_at   [NumBanks];
  int           bank_take      [NumBanks];
  longint       bank_grant_at  [NumBanks];
  int           grant_now      [NumBanks];

  flight_t      delivered_now  [       $];
  item_t        items          [       $];
  longint       next_uid;
  longint       locked_uid;
  longint       handshakes;
  longint       serial_count;
  longint       max_serial_out;

  logic         prev_valid;
  logic         prev_ready;
  sau_fab_rsp_t prev_rsp;
  int           stall_left;
  int           force_stall;

  // ==========================================================================
  // Counters
  // ==========================================================================
  int           errors;
  int           shown;
  int           tests_passed;
  int           tests_failed;

  longint       n_alloc;
  longint       n_discard;
  longint       n_rsp_out;
  longint       n_msg_out;
  longint       n_ooo;
  longint       n_full_cycles;
  longint       n_hold4_cycles;
  longint       n_stall_cycles;
  longint       n_tag_reuse;
  longint       n_reset_flush;
  longint       n_held_reset;
  longint       n_grant_early;
  longint       n_grant_same;
  longint       n_grant_late;
  longint       n_cancel_ok;
  longint       n_port_checks;

  function automatic void fail(string msg);
    errors++;
    if (shown < MaxShown) begin
      $display("[%0d] ERROR %s: %s", cyc, knobs.name, msg);
      shown++;
    end
  endfunction

  function automatic void clear_counters();
    n_alloc        = 0;
    n_discard      = 0;
    n_rsp_out      = 0;
    n_msg_out      = 0;
    n_ooo          = 0;
    n_full_cycles  = 0;
    n_hold4_cycles = 0;
    n_stall_cycles = 0;
    n_tag_reuse    = 0;
    n_reset_flush  = 0;
    n_held_reset   = 0;
    n_grant_early  = 0;
    n_grant_same   = 0;
    n_grant_late   = 0;
    n_cancel_ok    = 0;
    n_port_checks  = 0;
  endfunction

  // ==========================================================================
  // Stand-in responses
  // ==========================================================================
  function automatic logic [63:0] echo_data(longint serial);
    return {32'(serial) ^ 32'h5a5a_0000, ~32'(serial)};
  endfunction

  function automatic sau_status_e echo_status(longint serial);
    return (serial % 7 == 3) ? ST_RANGE : ST_OK;
  endfunction

  function automatic sau_op_e pick_other_op();
    sau_op_e ops[12] = '{
        OP_FETCH_ADD,
        OP_FETCH_AND,
        OP_SWAP,
        OP_CAS,
        OP_UMAX,
        OP_SMIN,
        OP_RELEASE,
        OP_DB_RING,
        OP_DB_ARM,
        OP_DB_CLAIM,
        OP_TIME_READ,
        OP_FETCH_XOR
    };
    return ops[$urandom_range(11, 0)];
  endfunction

  // ==========================================================================
  // Checks of one cycle
  // ==========================================================================
  function automatic bit item_matches(item_t it, sau_fab_rsp_t rsp);
    if (it.is_msg) begin
      return rsp.kind == FAB_SERVING && int'(rsp.source) == it.source && rsp.tag == '0
          && rsp.rsp.status == ST_OK && rsp.rsp.data == it.data;
    end
    return rsp.kind == FAB_RSP && int'(rsp.source) == it.source && int'(rsp.tag) == it.tag
        && rsp.rsp.status == sau_status_e'(it.status) && rsp.rsp.data == it.data;
  endfunction

  function automatic void check_cycle();
    int total;
    bit want_valid;
    bit want_hold  [NumBanks];
    int found;
    bit full_hold;

    // Request channel room
    total = 0;
    for (int s = 0; s < NumReq; s++) begin
      total += occ[s];
    end
    if (total > Depth) begin
      fail($sformatf("reference occupancy %0d above the table depth", total));
    end
    if (fab_req_ready !== (running && total < Depth)) begin
      fail($sformatf("request ready %b with %0d entries in use", fab_req_ready, total));
    end
    if (running && total == Depth) begin
      n_full_cycles++;
    end

    // Virtual ports offer the oldest request not yet taken
    for (int s = 0; s < NumReq; s++) begin
      bit want;

      want = !in_reset[s] && chan_q[s].size() > 0;
      if (port_valid[s] !== want) begin
        fail($sformatf("port %0d valid %b, expected %b", s, port_valid[s], want));
      end else if (want) begin
        n_port_checks++;
        if (port_req[s] !== chan_q[s][0].req) begin
          fail($sformatf("port %0d offers a request other than serial %0d", s, chan_q[s][0].serial
               ));
        end
      end
    end

    // Message entries and the advance hold
    for (int b = 0; b < NumBanks; b++) begin
      want_hold[b] = 1'b0;
    end
    want_valid = 1'b0;
    for (int i = 0; i < items.size(); i++) begin
      if (items[i].from <= cyc) begin
        if (items[i].hs_mark < 0) begin
          items[i].hs_mark = handshakes;
        end
        if (items[i].is_msg) begin
          want_hold[items[i].bank] = 1'b1;
          want_valid = 1'b1;
        end else if (!in_reset[items[i].source] || items[i].uid == locked_uid) begin
          want_valid = 1'b1;
        end
      end
    end
    full_hold = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      if (advance_hold[b] !== want_hold[b]) begin
        fail($sformatf("bank %0d advance hold %b, expected %b", b, advance_hold[b], want_hold[b]));
      end
      full_hold &= want_hold[b];
    end
    if (full_hold) begin
      n_hold4_cycles++;
    end

    // Response channel
    if (fab_rsp_valid !== want_valid) begin
      fail($sformatf("response valid %b, expected %b", fab_rsp_valid, want_valid));
    end
    if (prev_valid && !prev_ready) begin
      if (!fab_rsp_valid || fab_rsp !== prev_rsp) begin
        fail("presented transfer changed before it was taken");
      end
    end
    if (!fab_rsp_ready && fab_rsp_valid) begin
      n_stall_cycles++;
    end

    found = -1;
    if (fab_rsp_valid === 1'b1) begin
      for (int i = 0; i < items.size(); i++) begin
        if (items[i].from <= cyc && item_matches(items[i], fab_rsp)) begin
          if (found < 0 || items[i].uid == locked_uid) begin
            found = i;
          end
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "unexpected transfer kind %0d source %0d tag %0d data %h",
             fab_rsp.kind,
             fab_rsp.source,
             fab_rsp.tag,
             fab_rsp.rsp.data
             ));
      end
    end

    if (found >= 0 && !items[found].is_msg && in_reset[items[found].source]
        && items[found].uid != locked_uid) begin
      fail($sformatf("response of source %0d offered while it is in reset", items[found].source));
    end

    locked_uid = -1;
    if (found >= 0) begin
      if (fab_rsp_ready) begin
        item_t it;

        it = items[found];
        if (handshakes - it.hs_mark > longint'(NumCand)) begin
          fail($sformatf("transfer waited %0d handshakes", handshakes - it.hs_mark));
        end
        if (it.is_msg) begin
          n_msg_out++;
        end else begin
          n_rsp_out++;
          occ[it.source]--;
          if (it.serial < max_serial_out) begin
            n_ooo++;
          end
          if (it.serial > max_serial_out) begin
            max_serial_out = it.serial;
          end
          if (it.survived_reset) begin
            n_held_reset++;
          end
        end
        items.delete(found);
        handshakes++;
      end else begin
        locked_uid = items[found].uid;
      end
    end

    prev_valid = fab_rsp_valid;
    prev_ready = fab_rsp_ready;
    prev_rsp   = fab_rsp;
  endfunction

  // ==========================================================================
  // Stand-in core and channel partners, one cycle
  // ==========================================================================
  function automatic int grant_delay();
    if ($urandom_range(99, 0) < knobs.slow_grant_pct) begin
      return $urandom_range(60, 20);
    end
    return $urandom_range(knobs.grant_delay_max, 0);
  endfunction

  function automatic void accept_head(int s);
    req_rec_t rec;
    flight_t  fl;

    rec        = port_q[s].pop_front();
    fl.rec     = rec;
    fl.due     = cyc + longint'(Latency);
    fl.take_id = -1;
    fl.rsp     = '{status: echo_status(rec.serial), data: echo_data(rec.serial)};

    if (rec.req.op == OP_TAKE) begin
      take_t tk;

      fl.rsp.status = ST_OK;
      if (wait_take[s] >= 0) begin
        fl.rsp = '{status: ST_WAIT_BUSY, data: '0};
      end else if ($urandom_range(99, 0) < 20) begin
        fl.rsp.data = 64'(next_take % 256) | (64'(1) << TakeGrantedBit);
        next_take++;
      end else begin
        tk.source        = s;
        tk.lock          = int'(rec.req.addr[LockIdW-1:0]);
        tk.ticket        = next_take % knobs.ticket_space;
        tk.rsp_cycle     = -1;
        tk.grant_cycle   = -1;
        tk.dead          = 1'b0;
        takes[next_take] = tk;
        fl.take_id       = next_take;
        fl.rsp.data      = 64'(tk.ticket);
        wait_take[s]     = next_take;
        bank_jobs[tk.lock%NumBanks].push_back('{take_id: next_take,
                                              earliest: cyc + longint'(grant_delay())});
        next_take++;
      end
    end else if (rec.req.op == OP_CANCEL) begin
      int id;
      bit queued;

      // Only a wait whose advance has not started can still be canceled
      id     = wait_take[s];
      queued = 1'b0;
      if (id >= 0) begin
        int b;

        b = takes[id].lock % NumBanks;
        for (int j = 0; j < bank_jobs[b].size(); j++) begin
          if (bank_jobs[b][j].take_id == id) begin
            bank_jobs[b].delete(j);
            queued = 1'b1;
            break;
          end
        end
      end
      if (queued) begin
        takes[id].dead = 1'b1;
        wait_take[s]   = -1;
        fl.rsp         = '{status: ST_OK, data: 64'(takes[id].ticket)};
        n_cancel_ok++;
      end else begin
        fl.rsp = '{status: ST_NO_WAIT, data: '0};
      end
    end

    flights[s].push_back(fl);
  endfunction

  function automatic void flush_source(int s);
    int kept;

    chan_q[s].delete();
    port_q[s].delete();
    flights[s].delete();
    wait_take[s] = -1;
    for (int b = 0; b < NumBanks; b++) begin
      for (int j = bank_jobs[b].size() - 1; j >= 0; j--) begin
        if (takes[bank_jobs[b][j].take_id].source == s) begin
          bank_jobs[b].delete(j);
        end
      end
      if (bank_take[b] >= 0 && takes[bank_take[b]].source == s) begin
        takes[bank_take[b]].dead = 1'b1;
      end
    end

    // Responses of the source leave the table, except one already presented
    kept = 0;
    for (int i = items.size() - 1; i >= 0; i--) begin
      if (!items[i].is_msg && items[i].source == s) begin
        if (items[i].uid == locked_uid) begin
          items[i].survived_reset = 1'b1;
          kept++;
        end else begin
          items.delete(i);
        end
      end
    end
    n_reset_flush += longint'(occ[s]) - longint'(kept);
    occ[s] = kept;
  endfunction

  function automatic void advance_cycle();
    // Channel request
    if (fab_req_valid && fab_req_ready) begin
      int       s;
      req_rec_t rec;

      s = int'(fab_req.source);
      if (in_reset[s]) begin
        n_discard++;
      end else begin
        rec.serial = longint'(fab_req.req.data);
        rec.source = s;
        rec.tag    = int'(fab_req.tag);
        rec.req    = fab_req.req;
        for (int i = 0; i < chan_q[s].size(); i++) begin
          n_tag_reuse += (chan_q[s][i].tag == rec.tag);
        end
        for (int i = 0; i < port_q[s].size(); i++) begin
          n_tag_reuse += (port_q[s][i].tag == rec.tag);
        end
        for (int i = 0; i < flights[s].size(); i++) begin
          n_tag_reuse += (flights[s][i].rec.tag == rec.tag);
        end
        chan_q[s].push_back(rec);
        occ[s]++;
        n_alloc++;
      end
    end

    // Heads accepted by targets, then virtual port takes
    for (int s = 0; s < NumReq; s++) begin
      int pct;

      pct = knobs.skewed_accept ? 5 + (s * 37) % 95 : knobs.accept_pct;
      if (!generating) begin
        pct = 100;
      end
      if (!in_reset[s] && port_q[s].size() > 0 && $urandom_range(99, 0) < pct) begin
        accept_head(s);
      end
      if (port_valid[s] && port_ready[s]) begin
        port_q[s].push_back(chan_q[s].pop_front());
        if (port_q[s].size() > QueueDepth) begin
          fail($sformatf("port %0d pushed into a full queue", s));
        end
      end
    end

    // Serving advances start only without a hold
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_take[b] < 0 && cyc >= bank_free_at[b] && !advance_hold[b]) begin
        for (int j = 0; j < bank_jobs[b].size(); j++) begin
          if (bank_jobs[b][j].earliest <= cyc) begin
            bank_take[b]     = bank_jobs[b][j].take_id;
            bank_grant_at[b] = cyc + 2 + longint'($urandom_range(2, 0));
            bank_free_at[b]  = bank_grant_at[b] + 1;
            bank_jobs[b].delete(j);
            break;
          end
        end
      end
    end

    // Grants of this cycle need a message when the take answer has gone out
    for (int b = 0; b < NumBanks; b++) begin
      if (grant_now[b] >= 0) begin
        take_t tk;
        item_t it;

        tk = takes[grant_now[b]];
        if (tk.rsp_cycle >= 0 && tk.rsp_cycle <= cyc) begin
          it = '{
              uid: next_uid,
              is_msg: 1'b1,
              source: tk.source,
              tag: 0,
              status: ST_OK,
              data: 64'({8'(tk.ticket), 8'(tk.lock)}),
              from : cyc + 1,
              hs_mark: -1,
              serial: -1,
              bank: b,
              survived_reset: 1'b0
          };
          next_uid++;
          items.push_back(it);
          if (tk.rsp_cycle == cyc) begin
            n_grant_same++;
          end else begin
            n_grant_late++;
          end
        end else begin
          n_grant_early++;
        end
      end
    end

    // Core responses of this cycle are pending from the next
    foreach (delivered_now[k]) begin
      item_t it;

      it = '{
          uid: next_uid,
          is_msg: 1'b0,
          source: delivered_now[k].rec.source,
          tag: delivered_now[k].rec.tag,
          status: delivered_now[k].rsp.status,
          data: delivered_now[k].rsp.data,
          from : cyc + 1,
          hs_mark: -1,
          serial: delivered_now[k].rec.serial,
          bank: 0,
          survived_reset: 1'b0
      };
      next_uid++;
      items.push_back(it);
    end

    for (int s = 0; s < NumReq; s++) begin
      if (in_reset[s]) begin
        flush_source(s);
      end
    end
  endfunction

  // ==========================================================================
  // Inputs of the next cycle
  // ==========================================================================
  function automatic void drive_next();
    bit hold_valid;

    // Source resets
    for (int s = 0; s < NumReq; s++) begin
      if (reset_left[s] > 0) begin
        reset_left[s]--;
      end else if (generating && knobs.reset_pct > 0 && $urandom_range(
              9999, 0
          ) < knobs.reset_pct) begin
        reset_left[s] = $urandom_range(20, 1);
      end
    end
    if (generating && knobs.targeted_reset && locked_uid >= 0 && force_stall == 0) begin
      foreach (items[i]) begin
        if (items[i].uid == locked_uid && !items[i].is_msg && reset_left[items[i].source] == 0
            && $urandom_range(
                3, 0
            ) == 0) begin
          reset_left[items[i].source] = $urandom_range(5, 1);
          force_stall = $urandom_range(8, 2);
        end
      end
    end
    for (int s = 0; s < NumReq; s++) begin
      req_rst_n[s] <= !(reset_left[s] > 0);
    end

    // Grants, dropped for a waiter in reset
    for (int b = 0; b < NumBanks; b++) begin
      sau_grant_t g;

      g = '0;
      grant_now[b] = -1;
      if (bank_take[b] >= 0 && bank_grant_at[b] == cyc + 1) begin
        take_t tk;

        tk = takes[bank_take[b]];
        if (!tk.dead && !in_reset_next[tk.source]) begin
          g.valid = 1'b1;
          g.req_id = ReqIdW'(tk.source);
          g.lock = LockIdW'(tk.lock);
          g.ticket = TicketW'(tk.ticket);
          grant_now[b] = bank_take[b];
          takes[bank_take[b]].grant_cycle = cyc + 1;
          wait_take[tk.source] = -1;
        end
        bank_take[b] = -1;
      end
      grant[b] <= g;
    end

    // Core responses at acceptance plus four
    delivered_now.delete();
    for (int s = 0; s < NumReq; s++) begin
      sau_rsp_t rsp;
      logic     valid;

      valid = 1'b0;
      rsp   = '0;
      if (flights[s].size() > 0 && flights[s][0].due == cyc + 1 && !in_reset_next[s]) begin
        flight_t fl;

        fl = flights[s].pop_front();
        if (fl.take_id >= 0) begin
          takes[fl.take_id].rsp_cycle = cyc + 1;
          if (takes[fl.take_id].grant_cycle >= 0 && takes[fl.take_id].grant_cycle <= cyc) begin
            fl.rsp.data[TakeGrantedBit] = 1'b1;
          end
        end
        valid = 1'b1;
        rsp   = fl.rsp;
        delivered_now.push_back(fl);
      end
      port_rsp_valid[s] <= valid;
      port_rsp[s]       <= rsp;
    end

    // Virtual port room
    for (int s = 0; s < NumReq; s++) begin
      port_ready[s] <= port_q[s].size() < QueueDepth && !in_reset_next[s];
    end

    // Request channel, held while not taken
    hold_valid = fab_req_valid && !fab_req_ready;
    if (!hold_valid) begin
      if (generating && $urandom_range(99, 0) < knobs.req_pct) begin
        sau_fab_req_t r;
        int           roll;

        r            = '0;
        r.source     = SourceW'($urandom_range(knobs.num_sources - 1, 0));
        r.tag        = TagW'($urandom_range(knobs.num_tags - 1, 0));
        r.req.data   = 64'(serial_count);
        r.req.cmp    = {$urandom, $urandom};
        r.req.size64 = 1'($urandom_range(1, 0));
        roll         = $urandom_range(99, 0);
        if (roll < knobs.take_pct) begin
          r.req.op   = OP_TAKE;
          r.req.addr = AddrW'($urandom_range(knobs.lock_space - 1, 0));
        end else if (roll < knobs.take_pct + knobs.cancel_pct) begin
          r.req.op   = OP_CANCEL;
          r.req.addr = AddrW'($urandom_range(knobs.lock_space - 1, 0));
        end else begin
          r.req.op   = pick_other_op();
          r.req.addr = AddrW'($urandom);
        end
        serial_count++;
        fab_req_valid <= 1'b1;
        fab_req       <= r;
      end else begin
        fab_req_valid <= 1'b0;
      end
    end

    // Response channel stalls
    if (force_stall > 0) begin
      force_stall--;
      fab_rsp_ready <= 1'b0;
    end else if (!generating || knobs.stall == STALL_NONE) begin
      fab_rsp_ready <= 1'b1;
    end else if (stall_left > 0) begin
      stall_left--;
      fab_rsp_ready <= 1'b0;
    end else if (knobs.stall == STALL_RANDOM && $urandom_range(99, 0) < knobs.stall_pct) begin
      stall_left = $urandom_range(100, 1) - 1;
      fab_rsp_ready <= 1'b0;
    end else if (knobs.stall == STALL_LONG && $urandom_range(999, 0) < 8) begin
      stall_left = $urandom_range(400, 150);
      fab_rsp_ready <= 1'b0;
    end else begin
      fab_rsp_ready <= 1'b1;
    end
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  task automatic run_cycle();
    @(posedge clk);
    check_cycle();
    advance_cycle();
    for (int s = 0; s < NumReq; s++) begin
      in_reset_next[s] = !req_rst_n[s];
    end
    drive_next();
    cyc++;
    running  = 1'b1;
    in_reset = in_reset_next;
  endtask

  function automatic bit settled();
    if (items.size() != 0 || fab_req_valid) begin
      return 1'b0;
    end
    for (int s = 0; s < NumReq; s++) begin
      if (chan_q[s].size() != 0 || port_q[s].size() != 0 || flights[s].size() != 0
          || occ[s] != 0 || reset_left[s] != 0) begin
        return 1'b0;
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_take[b] >= 0 || bank_jobs[b].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic run_test(knobs_t k);
    int errors_before;
    int waited;
    int quiet;
    bit active;
    bit drained;

    knobs         = k;
    errors_before = errors;
    clear_counters();

    // Traffic, then a drain with every partner ready, then quiet cycles. One
    // call site of the cycle keeps the compiled simulation small.
    generating = 1'b1;
    waited     = 0;
    quiet      = 0;
    while (quiet < 4 && waited < k.cycles + DrainLimit) begin
      run_cycle();
      waited++;
      if (generating && waited >= k.cycles) begin
        generating = 1'b0;
      end
      quiet = (!generating && settled()) ? quiet + 1 : 0;
    end
    drained = settled();
    if (!drained) begin
      fail($sformatf("not drained: %0d transfers still expected", items.size()));
    end

    // A test that did not reach its situation proves nothing
    active = n_rsp_out > 100 && n_port_checks > 100;
    if (k.name == "out_of_order") begin
      active &= n_ooo > 100;
    end else if (k.name == "full_table") begin
      active &= n_full_cycles > 50;
    end else if (k.name == "backpressure") begin
      active &= n_hold4_cycles > 20 && n_msg_out > 50 && n_stall_cycles > 1000;
    end else if (k.name == "source_reset") begin
      active &= n_discard > 10 && n_reset_flush > 50 && n_held_reset > 3;
    end else if (k.name == "tag_reuse") begin
      active &= n_tag_reuse > 100;
    end else if (k.name == "grant_message") begin
      active &= n_grant_early > 20 && n_grant_same > 5 && n_grant_late > 20 && n_cancel_ok > 5;
    end
    if (!active) begin
      fail("test did not reach its situation");
    end

    $display("[%s] responses %0d, messages %0d, discarded %0d, out of order %0d", k.name,
             n_rsp_out, n_msg_out, n_discard, n_ooo);
    $display("[%s] full cycles %0d, four-bank hold cycles %0d, stall cycles %0d, tag reuse %0d",
             k.name, n_full_cycles, n_hold4_cycles, n_stall_cycles, n_tag_reuse);
    $display("[%s] canceled waits %0d", k.name, n_cancel_ok);
    $display("[%s] reset flushes %0d, held through reset %0d, grants early %0d, same %0d, late %0d",
             k.name, n_reset_flush, n_held_reset, n_grant_early, n_grant_same, n_grant_late);
    if (errors == errors_before) begin
      tests_passed++;
      $display("[%s] passed", k.name);
    end else begin
      tests_failed++;
      $display("[%s] FAILED with %0d errors", k.name, errors - errors_before);
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  function automatic knobs_t base_knobs(string name);
    knobs_t k;

    k.name            = name;
    k.cycles          = 6000;
    k.req_pct         = 90;
    k.take_pct        = 10;
    k.cancel_pct      = 2;
    k.accept_pct      = 60;
    k.skewed_accept   = 1'b0;
    k.stall           = STALL_NONE;
    k.stall_pct       = 10;
    k.reset_pct       = 0;
    k.targeted_reset  = 1'b0;
    k.num_tags        = 64;
    k.num_sources     = NumReq;
    k.grant_delay_max = 6;
    k.slow_grant_pct  = 0;
    k.lock_space      = 256;
    k.ticket_space    = 256;
    return k;
  endfunction

  initial begin
    knobs_t k;
    knobs_t tests[$];

    errors         = 0;
    shown          = 0;
    tests_passed   = 0;
    tests_failed   = 0;
    cyc            = 0;
    running        = 1'b0;
    next_take      = 0;
    next_uid       = 0;
    locked_uid     = -1;
    handshakes     = 0;
    serial_count   = 0;
    max_serial_out = -1;
    prev_valid     = 1'b0;
    prev_ready     = 1'b0;
    prev_rsp       = '0;
    stall_left     = 0;
    force_stall    = 0;
    generating     = 1'b0;
    knobs          = base_knobs("reset");
    for (int s = 0; s < NumReq; s++) begin
      in_reset[s]      = 1'b1;
      in_reset_next[s] = 1'b0;
      occ[s]           = 0;
      wait_take[s]     = -1;
      reset_left[s]    = 0;
    end
    for (int b = 0; b < NumBanks; b++) begin
      bank_free_at[b]  = 0;
      bank_take[b]     = -1;
      bank_grant_at[b] = 0;
      grant_now[b]     = -1;
    end

    rst_n          = 1'b0;
    req_rst_n      = '1;
    fab_req_valid  = 1'b0;
    fab_req        = '0;
    fab_rsp_ready  = 1'b1;
    port_ready     = '0;
    port_rsp_valid = '0;
    port_rsp       = '0;
    grant          = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    k = base_knobs("order");
    tests.push_back(k);

    k = base_knobs("out_of_order");
    k.skewed_accept = 1'b1;
    tests.push_back(k);

    k = base_knobs("full_table");
    k.req_pct = 100;
    k.stall = STALL_LONG;
    tests.push_back(k);

    k                 = base_knobs("backpressure");
    k.take_pct        = 60;
    k.cancel_pct      = 0;
    k.accept_pct      = 80;
    k.stall           = STALL_RANDOM;
    k.grant_delay_max = 12;
    k.cycles          = 12000;
    tests.push_back(k);

    k                = base_knobs("source_reset");
    k.stall          = STALL_RANDOM;
    k.stall_pct      = 3;
    k.reset_pct      = 30;
    k.targeted_reset = 1'b1;
    k.take_pct       = 30;
    k.cycles         = 12000;
    tests.push_back(k);

    k = base_knobs("tag_reuse");
    k.num_tags    = 2;
    k.num_sources = 4;
    k.accept_pct  = 30;
    tests.push_back(k);

    k                 = base_knobs("grant_message");
    k.req_pct         = 50;
    k.take_pct        = 30;
    k.cancel_pct      = 20;
    k.accept_pct      = 90;
    k.grant_delay_max = 5;
    k.slow_grant_pct  = 40;
    k.num_sources     = 8;
    k.lock_space      = 4;
    k.ticket_space    = 2;
    k.cycles          = 12000;
    tests.push_back(k);

    foreach (tests[i]) begin
      run_test(tests[i]);
    end

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "fabric interface unit test failed");
    end
    $finish;
  end

endmodule
