// ============================================================================
// tb_l2_data.sv
// Unit testbench of the L2 bank data path
// ============================================================================
module tb_l2_data;

  import sau_l2_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam sau_l2_cfg_t Cfg          = L2FullCfg;
  localparam int unsigned ClockHalf    = 5;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned QuietCycles  = 4;
  localparam int unsigned NumSets      = 4;
  localparam int unsigned NumWays      = 3;
  localparam int unsigned NumLocations = NumSets * NumWays;
  localparam int unsigned Trackers     = Cfg.trackers;
  localparam int unsigned History      = 3;

  // Sets 0 to 3 cover both macro pairs, and the ways include the last one
  localparam logic [5:0] TestSets[NumSets] = '{6'd0, 6'd1, 6'd2, 6'd63};
  localparam logic [2:0] TestWays[NumWays] = '{3'd0, 3'd5, 3'd7};

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================
  logic                        clk;
  logic                        rst_n;
  sau_l2_dreq_t                dreq;
  logic         [TrackerW-1:0] fill_tracker;
  logic         [   LineW-1:0] fill_data;
  sau_l2_bout_t                bout;
  sau_l2_done_t                done;
  sau_l2_wb_t                  wb;

  logic         [   LineW-1:0] gather       [Trackers];

  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  assign fill_data = gather[fill_tracker];

  sau_l2_data #(
    .Cfg (Cfg),
    .Bank(0)
  ) u_data (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .dreq_i        (dreq),
    .fill_tracker_o(fill_tracker),
    .fill_data_i   (fill_data),
    .bout_o        (bout),
    .done_o        (done),
    .wb_o          (wb)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  typedef struct packed {
    logic                   respond;
    logic                   victim;
    logic                   is_line;
    sau_l2_kind_e           kind;
    sau_l2_status_e         status;
    logic [PortW-1:0]       port;
    logic [L2TagW-1:0]      tag;
    logic                   store;
    logic                   drain_epoch;
    logic [ResetEpochW-1:0] reset_epoch;
    logic [LineW-1:0]       data;
    logic [TrackerW-1:0]    tracker;
    logic [LineAddrW-1:0]   victim_line;
    logic [LineW-1:0]       victim_data;
  } expect_t;

  logic [LineW-1:0] model_line[NumLocations];

  // Written from the operation's definition, not from the ALU's structure
  function automatic logic [63:0] reference_value(sau_l2_op_e op, logic size64, logic [63:0] old,
                                                  logic [63:0] operand, logic [63:0] compare);
    logic [63:0] left;
    logic [63:0] right;
    logic [63:0] result;
    logic        signed_less;
    logic        unsigned_less;

    left  = size64 ? old : {32'h0, old[31:0]};
    right = size64 ? operand : {32'h0, operand[31:0]};
    if (size64) begin
      signed_less = $signed(left) < $signed(right);
    end else begin
      signed_less = $signed(left[31:0]) < $signed(right[31:0]);
    end
    unsigned_less = left < right;
    case (op)
      L2_FETCH_ADD: result = left + right;
      L2_FETCH_AND: result = left & right;
      L2_FETCH_OR:  result = left | right;
      L2_FETCH_XOR: result = left ^ right;
      L2_SWAP:      result = right;
      L2_CAS:       result = (left == (size64 ? compare : {32'h0, compare[31:0]})) ? right : left;
      L2_SMIN:      result = signed_less ? left : right;
      L2_SMAX:      result = signed_less ? right : left;
      L2_UMIN:      result = unsigned_less ? left : right;
      L2_UMAX:      result = unsigned_less ? right : left;
      default:      result = left;
    endcase
    return size64 ? result : {32'h0, result[31:0]};
  endfunction

  function automatic int unsigned location_index(logic [5:0] set, logic [2:0] way);
    for (int unsigned s = 0; s < NumSets; s++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        if ((TestSets[s] == set) && (TestWays[w] == way)) begin
          return s * NumWays + w;
        end
      end
    end
    return 0;
  endfunction

  // Applies a request to the model in issue order and returns what the
  // data-out stage must show one cycle later
  function automatic expect_t apply(sau_l2_dreq_t request);
    expect_t            result;
    int unsigned        index;
    int unsigned        chunk;
    int unsigned        word;
    logic        [63:0] old_word;
    logic        [63:0] new_value;
    logic        [63:0] old_value;

    result = '0;
    if (!request.valid) begin
      return result;
    end
    index              = location_index(request.set, request.way);
    chunk              = request.offset[3:2];
    word               = request.offset[3:1];
    result.respond     = request.respond;
    result.victim      = request.victim;
    result.is_line     = request.op == L2_READ_LINE;
    result.status      = request.status;
    result.port        = request.port;
    result.tag         = request.tag;
    result.store       = request.store;
    result.drain_epoch = request.drain_epoch;
    result.reset_epoch = request.reset_epoch;
    result.tracker     = request.tracker;
    result.victim_line = request.victim_line;
    if (request.op <= L2_UMAX) begin
      result.kind = L2_RSP_ATOMIC;
    end else if ((request.op == L2_READ) || (request.op == L2_READ_LINE)) begin
      result.kind = L2_RSP_DATA;
    end else begin
      result.kind = L2_RSP_ACK;
    end

    if (request.victim) begin
      result.victim_data = model_line[index];
    end
    if (request.fill) begin
      model_line[index] = gather[request.tracker];
    end
    if (!request.perform) begin
      return result;
    end

    case (request.op)
      L2_READ_LINE: result.data = model_line[index];
      L2_READ: begin
        for (int unsigned b = 0; b < MaskW; b++) begin
          if (request.mask[b]) begin
            result.data[b*8+:8] = model_line[index][chunk*ChunkW+b*8+:8];
          end
        end
      end
      L2_WRITE: begin
        for (int unsigned b = 0; b < MaskW; b++) begin
          if (request.mask[b]) begin
            model_line[index][chunk*ChunkW+b*8+:8] = request.data[b*8+:8];
          end
        end
      end
      default: begin
        old_word = model_line[index][word*64+:64];
        if (!request.size64 && request.offset[0]) begin
          old_value = {32'h0, old_word[63:32]};
        end else if (!request.size64) begin
          old_value = {32'h0, old_word[31:0]};
        end else begin
          old_value = old_word;
        end
        new_value = reference_value(request.op, request.size64, old_value, request.data[63:0],
                                    request.data[127:64]);
        result.data[63:0] = old_value;
        if (request.size64) begin
          model_line[index][word*64+:64] = new_value;
        end else if (request.offset[0]) begin
          model_line[index][word*64+32+:32] = new_value[31:0];
        end else begin
          model_line[index][word*64+:32] = new_value[31:0];
        end
      end
    endcase
    return result;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic logic [LineW-1:0] random_line();
    logic [LineW-1:0] line;

    for (int unsigned index = 0; index < LineW / 32; index++) begin
      line[index*32+:32] = $urandom();
    end
    return line;
  endfunction

  function automatic sau_l2_dreq_t base_request(int unsigned location);
    sau_l2_dreq_t request;

    request             = '0;
    request.valid       = 1'b1;
    request.set         = TestSets[location/NumWays];
    request.way         = TestWays[location%NumWays];
    request.port        = PortW'($urandom_range(0, Cfg.num_ports - 1));
    request.tag         = L2TagW'($urandom());
    request.drain_epoch = 1'($urandom());
    request.reset_epoch = ResetEpochW'($urandom());
    request.tracker     = TrackerW'($urandom_range(0, Trackers - 1));
    request.victim_line = {LineAddrW'($urandom()) >> 2, 2'b00};
    return request;
  endfunction

  function automatic sau_l2_dreq_t random_request(int unsigned location, int unsigned cycle);
    sau_l2_dreq_t request;
    int unsigned pick;
    logic [4:0] atomic_op;

    request = base_request(location);
    pick    = $urandom_range(0, 99);
    if (pick < 8) begin
      request.fill    = 1'b1;
      request.op      = L2_READ_LINE;
      request.tracker = TrackerW'(cycle % Trackers);
    end else if (pick < 23) begin
      request.op      = L2_READ;
      request.respond = 1'b1;
      request.perform = 1'b1;
      request.offset  = 4'($urandom());
      request.mask    = MaskW'($urandom());
      if (request.mask == '0) begin
        request.mask = 16'h0001;
      end
    end else if (pick < 35) begin
      request.op        = L2_READ_LINE;
      request.read_line = 1'b1;
      request.respond   = 1'b1;
      request.perform   = 1'b1;
    end else if (pick < 55) begin
      request.op      = L2_WRITE;
      request.respond = 1'b1;
      request.perform = 1'b1;
      request.store   = 1'b1;
      request.offset  = 4'($urandom());
      request.mask    = MaskW'($urandom());
      request.data    = {$urandom(), $urandom(), $urandom(), $urandom()};
    end else if (pick < 85) begin
      atomic_op       = 5'($urandom_range(0, 9));
      request.op      = sau_l2_op_e'(atomic_op);
      request.respond = 1'b1;
      request.perform = 1'b1;
      request.store   = 1'b1;
      request.size64  = 1'($urandom());
      request.offset  = 4'($urandom());
      if (request.size64) begin
        request.offset[0] = 1'b0;
      end
      // Small operands make compare-and-swap hits and equal compares likely
      if ($urandom_range(0, 1) == 0) begin
        request.data = {64'(0), 64'($urandom_range(0, 3))};
      end else begin
        request.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
    end else if (pick < 90) begin
      request.victim = 1'b1;
      request.op     = L2_READ_LINE;
    end else if (pick < 96) begin
      request.respond   = 1'b1;
      request.op        = sau_l2_op_e'(5'($urandom()));
      request.status    = sau_l2_status_e'($urandom_range(1, 4));
      request.store     = l2_is_store(request.op);
      request.read_line = request.op == L2_READ_LINE;
    end else begin
      // Parked: passes the data path without effect
      request.op = L2_WRITE;
    end
    return request;
  endfunction

  function automatic logic needs_line(sau_l2_dreq_t request);
    return request.valid && (request.perform || request.victim);
  endfunction

  function automatic logic writes(sau_l2_dreq_t request);
    return request.valid && (request.fill || (request.perform && request.store));
  endfunction

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  sau_l2_dreq_t issued        [History];
  expect_t      pending;
  logic         pending_valid;
  int unsigned  passed;
  int unsigned  failed;
  int unsigned  forwarded;
  int unsigned  seed;

  task automatic check(logic condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $error("%s", message);
      end
    end
  endtask

  task automatic check_outputs();
    check(bout.valid == (pending_valid && pending.respond), "response valid");
    check(done.valid == (pending_valid && pending.respond), "end valid");
    check(wb.valid == (pending_valid && pending.victim), "victim valid");
    if (pending_valid && pending.respond) begin
      check(
          bout.port == pending.port && bout.tag == pending.tag &&
            bout.reset_epoch == pending.reset_epoch,
          "response port, tag and epoch");
      check(bout.kind == pending.kind, $sformatf(
            "response kind %0d, expected %0d", bout.kind, pending.kind));
      check(bout.status == pending.status, "response status");
      check(bout.is_line == pending.is_line, "response length");
      check(bout.data == pending.data, $sformatf(
            "response data %h, expected %h", bout.data, pending.data));
      check(
          done.port == pending.port && done.store == pending.store &&
            done.drain_epoch == pending.drain_epoch && done.reset_epoch == pending.reset_epoch,
          "end fields");
    end
    if (pending_valid && pending.victim) begin
      check(wb.tracker == pending.tracker && wb.line == pending.victim_line, "victim tracker");
      check(wb.data == pending.victim_data, "victim data");
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    $display("tb_l2_data: seed %0d", seed);

    passed        = 0;
    failed        = 0;
    forwarded     = 0;
    pending_valid = 1'b0;
    dreq          = '0;
    for (int unsigned index = 0; index < History; index++) begin
      issued[index] = '0;
    end
    for (int unsigned index = 0; index < Trackers; index++) begin
      gather[index] = '0;
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < NumLocations + RandomCycles + QuietCycles; cycle++) begin
      sau_l2_dreq_t request;
      int unsigned  location;

      @(negedge clk);
      check_outputs();

      // Fill every location first, then random traffic on the few lines
      request = '0;
      if (cycle < NumLocations) begin
        request         = base_request(cycle);
        request.fill    = 1'b1;
        request.op      = L2_READ_LINE;
        request.tracker = TrackerW'(cycle % Trackers);
      end else if ((cycle < NumLocations + RandomCycles) && ($urandom_range(0, 9) != 0)) begin
        location = $urandom_range(0, NumLocations - 1);
        request  = random_request(location, cycle);
      end

      // The decision never reads a pair two cycles behind a write of another
      // row of it, so such a request goes to the writer's row instead
      if (needs_line(
              request
          ) && writes(
              issued[1]
          ) && (request.set[0] == issued[1].set[0]) &&
              ((request.set != issued[1].set) || (request.way != issued[1].way))) begin
        request.set = issued[1].set;
        request.way = issued[1].way;
      end

      if (needs_line(
              request
          ) && ((writes(
              issued[0]
          ) && (request.set == issued[0].set) && (request.way == issued[0].way)) || (writes(
              issued[1]
          ) && (request.set == issued[1].set) && (request.way == issued[1].way)))) begin
        forwarded++;
      end

      if (request.fill) begin
        gather[request.tracker] = random_line();
      end
      pending       = apply(request);
      pending_valid = request.valid;
      dreq          = request;
      issued[2]     = issued[1];
      issued[1]     = issued[0];
      issued[0]     = request;
    end

    $display("tb_l2_data: %0d requests read a forwarded line", forwarded);
    check(forwarded > 1000, "forwarding exercised");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_l2_data failed");
    end
    $finish;
  end

endmodule
