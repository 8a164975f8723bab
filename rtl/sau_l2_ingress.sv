// ============================================================================
// sau_l2_ingress.sv
// L2 port queues, checks and bank arbitration
// ============================================================================
module sau_l2_ingress
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg   = L2FullCfg,
  parameter type         req_t = sau_l2_req_t,

  localparam int unsigned NumPorts = Cfg.num_ports,
  localparam int unsigned NumBanks = Cfg.num_banks,
  localparam int unsigned RoomW    = 4,
  localparam int unsigned DiscardW = 3
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Request ports
  input  logic [NumPorts-1:0] req_rst_ni,
  input  logic [NumPorts-1:0] req_valid_i,
  output logic [NumPorts-1:0] req_ready_o,
  input  req_t [NumPorts-1:0] req_i,

  // Port resets
  output logic [NumPorts-1:0]                  in_reset_o,
  output logic [NumPorts-1:0][ResetEpochW-1:0] reset_epoch_o,

  // Drain counts
  input  logic [NumPorts-1:0]                    drain_epoch_i,
  output logic [NumPorts-1:0]                    store_hs_o,
  output logic [NumPorts-1:0][1:0][DiscardW-1:0] discard_o,

  // Output queue reservation
  input  logic [NumPorts-1:0][RoomW-1:0] room_i,
  output logic [NumPorts-1:0]            reserve_o,
  output logic [NumPorts-1:0]            reserve_line_o,

  // Bank candidates
  output logic           [NumBanks-1:0] new_valid_o,
  output sau_l2_breq_t   [NumBanks-1:0] new_req_o,
  input  logic           [NumBanks-1:0] new_accept_i,
  input  sau_l2_hazard_t [NumBanks-1:0] hazard_next_i,
  input  sau_l2_done_t   [NumBanks-1:0] done_i,

  // Read by assertions only
  input sau_l2_hazard_t [NumBanks-1:0] hazard_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned Depth = Cfg.port_queue_depth;
  localparam int unsigned QueuePtrW = $clog2(Depth);
  localparam int unsigned QueueCountW = $clog2(Depth + 1);
  localparam int unsigned BankBits = l2_bank_bits(NumBanks);
  localparam int unsigned PairBit = BankLsb + BankBits;
  localparam int unsigned NumEpochs = 1 << ResetEpochW;
  localparam int unsigned FlightW = $clog2(Cfg.out_queue_beats + 1);
  localparam int unsigned DoneSumW = $clog2(NumBanks + 1);
  localparam int unsigned LineBeats = BeatsPerLine;

  localparam logic [L2AddrW-1:0] BankMask = L2AddrW'(NumBanks - 1);

  // A queued request: the port's transfer after its checks, with the drain
  // epoch of its handshake
  typedef struct packed {
    sau_l2_op_e         op;
    logic [L2TagW-1:0]  tag;
    logic [L2AddrW-1:0] addr;
    logic               size64;
    logic [MaskW-1:0]   mask;
    logic [ChunkW-1:0]  data;
    logic               keep;
    sau_l2_status_e     status;
    logic               drain_epoch;
  } entry_t;

  function automatic logic [BankW-1:0] bank_of(logic [L2AddrW-1:0] addr);
    return BankW'((addr >> BankLsb) & BankMask);
  endfunction

  function automatic logic [NumPorts-1:0] lowest(logic [NumPorts-1:0] ports);
    return ports & (~ports + 1'b1);
  endfunction

  // Requesting ports at or below each position, counted up to two by a
  // log-depth prefix, so the round robin finds its first and second port in
  // a few gate levels
  typedef struct packed {
    logic [NumPorts-1:0] one;
    logic [NumPorts-1:0] two;
  } prefix_t;

  function automatic prefix_t prefix_count(logic [NumPorts-1:0] ports);
    prefix_t count;

    count.one = ports;
    count.two = '0;
    for (int unsigned span = 1; span < NumPorts; span = span * 2) begin
      count.two = count.two | (count.two << span) | (count.one & (count.one << span));
      count.one = count.one | (count.one << span);
    end
    return count;
  endfunction

  function automatic logic [NumPorts-1:0] first_of(logic [NumPorts-1:0] ports,
                                                   logic [NumPorts-1:0] at_or_below);
    return ports & ~(at_or_below << 1);
  endfunction

  function automatic logic [NumPorts-1:0] second_of(logic [NumPorts-1:0] ports, prefix_t count);
    return ports & (count.one << 1) & ~(count.two << 1);
  endfunction

  function automatic logic pair_of(logic [L2AddrW-1:0] addr);
    return (Cfg.sets_per_bank > 1) ? addr[PairBit] : 1'b0;
  endfunction

  // A data read at another line of a pair that the bank may write two
  // cycles earlier
  function automatic logic hazard_holds(sau_l2_hazard_t hazard, logic ok, logic pair,
                                        logic [LineAddrW-1:0] line);
    return hazard.valid && ok && (pair == hazard.pair) && (line != hazard.line);
  endfunction

  // ==========================================================================
  // Configuration checks
  // ==========================================================================
  if (Depth < 2 || Depth > (1 << DiscardW) - 1) begin : g_cfg_depth
    $error("port_queue_depth %0d is outside 2 to %0d", Depth, (1 << DiscardW) - 1);
  end

  if (NumBanks < 1 || NumBanks > (1 << BankW) || (NumBanks & (NumBanks - 1)) != 0)
  begin : g_cfg_banks
    $error("num_banks %0d is not a power of two up to %0d", NumBanks, 1 << BankW);
  end

  if (NumPorts > (1 << PortW) || Cfg.num_cores > NumPorts) begin : g_cfg_ports
    $error("num_ports %0d or num_cores %0d does not fit", NumPorts, Cfg.num_cores);
  end

  if (Cfg.out_queue_beats < LineBeats || Cfg.out_queue_beats >= (1 << RoomW)) begin : g_cfg_room
    $error("out_queue_beats %0d does not fit the room field", Cfg.out_queue_beats);
  end

  // ==========================================================================
  // Port queues
  // ==========================================================================
  // Each queue is a ring of Depth entries, and its head is the entry at the
  // read pointer. A pop moves the pointer and loads a few registered flags
  // of the next head, so the late pop never meets the wide entry fields.
  logic   [NumPorts-1:0]               pop;
  logic   [NumPorts-1:0]               in_reset;
  logic   [NumPorts-1:0][NumBanks-1:0] head_for_bank;
  logic   [NumPorts-1:0]               head_line;
  logic   [NumPorts-1:0]               head_pair;
  logic   [NumPorts-1:0]               head_ok;
  logic   [NumPorts-1:0][NumBanks-1:0] head_held;
  logic   [NumPorts-1:0][NumBanks-1:0] head_eligible;
  entry_t [NumPorts-1:0]               head;

  assign in_reset   = ~req_rst_ni;
  assign in_reset_o = in_reset;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    localparam bit IsCore = p < Cfg.num_cores;

    // ------------------------------------------------------------------------
    // Checks
    // ------------------------------------------------------------------------
    entry_t entry_in;
    logic   misaligned;
    logic   push;
    logic   is_store_in;

    assign misaligned = req_i[p].size64 ? (req_i[p].addr[2:0] != '0) : (req_i[p].addr[1:0] != '0);

    always_comb begin
      entry_in.op          = sau_l2_op_e'(req_i[p].op);
      entry_in.tag         = req_i[p].tag;
      entry_in.addr        = req_i[p].addr;
      entry_in.size64      = req_i[p].size64;
      entry_in.mask        = req_i[p].mask;
      entry_in.data        = req_i[p].data;
      entry_in.keep        = IsCore && req_i[p].keep && (req_i[p].op == L2_WRITE);
      entry_in.drain_epoch = drain_epoch_i[p];

      if (!l2_is_known(req_i[p].op)) begin
        entry_in.status = L2_ST_BAD_OP;
      end else if (l2_is_atomic(req_i[p].op) && misaligned) begin
        entry_in.status = L2_ST_MISALIGNED;
      end else if ((req_i[p].op inside {L2_READ, L2_WRITE}) && (req_i[p].mask == '0)) begin
        entry_in.status = L2_ST_EMPTY_MASK;
      end else begin
        entry_in.status = L2_ST_OK;
      end
    end

    assign push          = req_valid_i[p] && req_ready_o[p];
    assign is_store_in   = l2_is_store(req_i[p].op);
    assign store_hs_o[p] = push && is_store_in;

    // ------------------------------------------------------------------------
    // Queue
    // ------------------------------------------------------------------------
    entry_t [      Depth-1:0] queue_q;
    logic   [      Depth-1:0] queue_valid_q;
    logic   [      Depth-1:0] queue_store_q;
    logic   [      Depth-1:0] queue_epoch_q;
    logic   [  QueuePtrW-1:0] read_ptr_q;
    logic   [  QueuePtrW-1:0] write_ptr_q;
    logic   [QueueCountW-1:0] count_q;
    logic   [  QueuePtrW-1:0] second_ptr;
    logic                     head_valid;
    logic                     second_valid;
    logic   [QueueCountW-1:0] count_kept;
    logic   [QueueCountW-1:0] count_popped;

    function automatic logic [QueuePtrW-1:0] next_ptr(logic [QueuePtrW-1:0] ptr);
      return (ptr == QueuePtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
    endfunction

    assign second_ptr   = next_ptr(read_ptr_q);
    assign head_valid   = count_q != '0;
    assign second_valid = count_q > QueueCountW'(1);
    assign count_kept   = count_q + QueueCountW'(push);
    assign count_popped = count_kept - 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queue_valid_q <= '0;
        queue_store_q <= '0;
        queue_epoch_q <= '0;
        read_ptr_q    <= '0;
        write_ptr_q   <= '0;
        count_q       <= '0;
      end else if (in_reset[p]) begin
        queue_valid_q <= '0;
        read_ptr_q    <= '0;
        write_ptr_q   <= '0;
        count_q       <= '0;
      end else begin
        if (pop[p]) begin
          queue_valid_q[read_ptr_q] <= 1'b0;
          read_ptr_q                <= second_ptr;
        end
        if (push) begin
          queue_valid_q[write_ptr_q] <= 1'b1;
          queue_store_q[write_ptr_q] <= is_store_in;
          queue_epoch_q[write_ptr_q] <= drain_epoch_i[p];
          write_ptr_q                <= next_ptr(write_ptr_q);
        end
        count_q <= pop[p] ? count_popped : count_kept;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        queue_q[write_ptr_q] <= entry_in;
      end
    end

    // Head and the entry behind it
    entry_t head_entry;
    entry_t second_entry;

    always_comb begin
      head_entry   = '0;
      second_entry = '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        if (read_ptr_q == QueuePtrW'(i)) begin
          head_entry = head_entry | queue_q[i];
        end
        if (second_ptr == QueuePtrW'(i)) begin
          second_entry = second_entry | queue_q[i];
        end
      end
    end

    // ------------------------------------------------------------------------
    // Head flags
    // ------------------------------------------------------------------------
    // The flags that the bank arbiters read are registered for the head of
    // the next cycle. Each source is decoded ahead of the late pop, which
    // drives only the final select of a few bits.
    logic [NumBanks-1:0] head_for_bank_q;
    logic                head_line_q;
    logic                head_ok_q;

    logic [NumBanks-1:0] entry_for_bank;
    logic [NumBanks-1:0] second_for_bank;
    logic                entry_line;
    logic                second_line;
    logic                entry_ok;
    logic                second_ok;

    assign entry_line  = entry_in.op == L2_READ_LINE;
    assign second_line = second_entry.op == L2_READ_LINE;
    assign entry_ok    = entry_in.status == L2_ST_OK;
    assign second_ok   = second_entry.status == L2_ST_OK;

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank_flag
      assign entry_for_bank[b]  = bank_of(entry_in.addr) == BankW'(b);
      assign second_for_bank[b] = bank_of(second_entry.addr) == BankW'(b);
    end

    // Next head after a pop
    logic [NumBanks-1:0] popped_for_bank;
    logic                popped_line;
    logic                popped_ok;

    assign popped_for_bank = second_valid ? second_for_bank : (push ? entry_for_bank : '0);
    assign popped_line     = second_valid ? second_line : entry_line;
    assign popped_ok       = second_valid ? second_ok : entry_ok;

    // Next head without a pop
    logic [NumBanks-1:0] kept_for_bank;
    logic                kept_line;
    logic                kept_ok;

    assign kept_for_bank = head_valid ? head_for_bank_q : (push ? entry_for_bank : '0);
    assign kept_line     = head_valid ? head_line_q : entry_line;
    assign kept_ok       = head_valid ? head_ok_q : entry_ok;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_for_bank_q <= '0;
        head_line_q     <= 1'b0;
        head_ok_q       <= 1'b0;
      end else begin
        head_for_bank_q <= in_reset[p] ? '0 : pop[p] ? popped_for_bank : kept_for_bank;
        head_line_q     <= pop[p] ? popped_line : kept_line;
        head_ok_q       <= pop[p] ? popped_ok : kept_ok;
      end
    end

    // ------------------------------------------------------------------------
    // Data hazard hold
    // ------------------------------------------------------------------------
    // The hold is registered for the head of the next cycle against the
    // tag-read stage's hazard, which the compare stage carries in that
    // cycle. Each possible next head is compared, and the late pop only
    // picks one of the results.
    logic [LineAddrW-1:0] head_line_addr;
    logic [LineAddrW-1:0] second_line_addr;
    logic [LineAddrW-1:0] entry_line_addr;
    logic [ NumBanks-1:0] held_stay;
    logic [ NumBanks-1:0] held_second;
    logic [ NumBanks-1:0] held_entry;
    logic [ NumBanks-1:0] held_popped;
    logic [ NumBanks-1:0] held_kept;
    logic [ NumBanks-1:0] held_q;

    assign head_line_addr   = head_entry.addr[L2AddrW-1:LineOffW];
    assign second_line_addr = second_entry.addr[L2AddrW-1:LineOffW];
    assign entry_line_addr  = entry_in.addr[L2AddrW-1:LineOffW];

    for (genvar b = 0; b < NumBanks; b++) begin : g_hold
      assign held_stay[b] = hazard_holds(
          hazard_next_i[b], head_ok_q, pair_of(head_entry.addr), head_line_addr
      );
      assign held_second[b] = hazard_holds(
          hazard_next_i[b], second_ok, pair_of(second_entry.addr), second_line_addr
      );
      assign held_entry[b] = hazard_holds(
          hazard_next_i[b], entry_ok, pair_of(entry_in.addr), entry_line_addr
      );
    end

    assign held_popped = second_valid ? held_second : held_entry;
    assign held_kept   = head_valid ? held_stay : held_entry;

    // Banks the head may compete for, with its bank flags and hold joined
    // ahead of the register to save a gate in the round robin
    logic [NumBanks-1:0] eligible_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q     <= '0;
        eligible_q <= '0;
      end else begin
        held_q <= pop[p] ? held_popped : held_kept;
        eligible_q <= in_reset[p] ? '0 : pop[p] ? popped_for_bank & ~held_popped
                                                : kept_for_bank & ~held_kept;
      end
    end

    assign head_for_bank[p] = head_for_bank_q;
    assign head[p]          = head_entry;
    assign head_line[p]     = head_line_q;
    assign head_pair[p]     = pair_of(head_entry.addr);
    assign head_ok[p]       = head_ok_q;
    assign head_held[p]     = held_q;
    assign head_eligible[p] = eligible_q;

    // ------------------------------------------------------------------------
    // Queue discards
    // ------------------------------------------------------------------------
    always_comb begin
      for (int unsigned e = 0; e < 2; e++) begin
        discard_o[p][e] = '0;
        if (in_reset[p]) begin
          for (int unsigned i = 0; i < Depth; i++) begin
            discard_o[p][e] += DiscardW'(queue_valid_q[i] && queue_store_q[i]
                                         && (queue_epoch_q[i] == e[0]));
          end
        end
      end
    end

    // ------------------------------------------------------------------------
    // Reset epoch and requests in flight
    // ------------------------------------------------------------------------
    // Admitted requests are counted per reset epoch until their bank reports
    // them done. The reservation of output beats bounds the total in flight.
    // A reset moves the port to the next epoch only after a handshake in the
    // current one, because an epoch without one has nothing in flight. Ready
    // then keeps the port out of a next epoch that still has requests in
    // flight, so no run of resets comes back to a busy epoch.
    logic                                 reset_seen_q;
    logic                                 handed_q;
    logic                                 epoch_advance;
    logic [ResetEpochW-1:0]               epoch_q;
    logic [  NumEpochs-1:0][ FlightW-1:0] flight_q;
    logic [ResetEpochW-1:0]               epoch_d;
    logic [  NumEpochs-1:0][ FlightW-1:0] flight_d;
    logic [  NumEpochs-1:0][DoneSumW-1:0] done_count;
    logic                                 admit_q;
    logic [ResetEpochW-1:0]               admit_epoch_q;

    assign epoch_advance = in_reset[p] && !reset_seen_q && handed_q;
    assign epoch_d       = epoch_q + ResetEpochW'(epoch_advance);

    // An admission is counted one cycle after its pop, to keep the late pop
    // off the counters. The next count, which ready reads, includes it.
    always_comb begin
      for (int unsigned e = 0; e < NumEpochs; e++) begin
        done_count[e] = '0;
        for (int unsigned b = 0; b < NumBanks; b++) begin
          done_count[e] += DoneSumW'(done_i[b].valid && (done_i[b].port == PortW'(p))
                                     && (done_i[b].reset_epoch == ResetEpochW'(e)));
        end
        flight_d[e] = flight_q[e] + FlightW'(admit_q && (admit_epoch_q == ResetEpochW'(e)))
                    - FlightW'(done_count[e]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reset_seen_q  <= 1'b0;
        handed_q      <= 1'b0;
        epoch_q       <= '0;
        flight_q      <= '0;
        admit_q       <= 1'b0;
        admit_epoch_q <= '0;
      end else begin
        reset_seen_q  <= in_reset[p];
        handed_q      <= (handed_q && !epoch_advance) || push;
        epoch_q       <= epoch_d;
        flight_q      <= flight_d;
        admit_q       <= pop[p];
        admit_epoch_q <= epoch_q;
      end
    end

    assign reset_epoch_o[p] = epoch_q;

    // ------------------------------------------------------------------------
    // Ready
    // ------------------------------------------------------------------------
    // Ready is registered from the next queue fill and the in-flight count
    // of the epoch that the next port reset would enter, and then gated by
    // the port reset level.
    logic ready_q;
    logic room_kept;
    logic epoch_free_d;

    // A pop always leaves room, because the queue never holds more than
    // Depth entries with the push counted. The pop is therefore only the
    // last term of ready, and the epoch after the next one gains no
    // admission in this cycle.
    assign room_kept    = in_reset[p] || (count_kept < QueueCountW'(Depth));
    assign epoch_free_d = flight_d[epoch_d+1'b1] == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q <= 1'b0;
      end else begin
        ready_q <= epoch_free_d && (room_kept || pop[p]);
      end
    end

    assign req_ready_o[p] = ready_q && req_rst_ni[p];
  end

  // ==========================================================================
  // Bank arbitration
  // ==========================================================================
  // A port competes for its head's bank unless its output queue lacks room
  // for the response or the bank's data hazard holds it. The port resets
  // arrive late, so the search also finds the runner-up, and a winner in
  // reset hands the grant to it. Only when both are in reset does the bank
  // go without a new request for that cycle.
  logic [NumPorts-1:0]               room_ok;
  logic [NumBanks-1:0][NumPorts-1:0] request;
  logic [NumBanks-1:0][NumPorts-1:0] grant;
  logic [NumBanks-1:0]               admit;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      room_ok[p] = head_line[p] ? (room_i[p] >= RoomW'(LineBeats)) : (room_i[p] != '0);
    end

    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        request[b][p] = head_eligible[p][b] && room_ok[p];
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    // Round robin from the port after the last one admitted. All ones and
    // all zeros both start the search at port 0.
    logic    [NumPorts-1:0] mask_q;
    logic    [NumPorts-1:0] masked;
    logic    [NumPorts-1:0] rest;
    prefix_t                masked_count;
    logic    [NumPorts-1:0] rest_count;
    prefix_t                request_count;
    logic    [NumPorts-1:0] winner;
    logic    [NumPorts-1:0] runner_up;
    logic    [NumPorts-1:0] winner_above;
    logic    [NumPorts-1:0] runner_up_above;
    logic                   winner_reset;
    logic                   runner_up_reset;
    logic                   any_request;
    logic                   two_requests;

    assign masked = request[b] & mask_q;
    assign rest   = request[b] & ~mask_q;

    always_comb begin
      masked_count  = prefix_count(masked);
      rest_count    = prefix_count(rest).one;
      request_count = prefix_count(request[b]);

      // The ports above a pick are taken from the prefix that found it,
      // which is set from the pick upwards, to keep a second prefix off the
      // path into the round-robin pointer.
      if (masked_count.one[NumPorts-1]) begin
        winner       = first_of(masked, masked_count.one);
        winner_above = masked_count.one << 1;
      end else begin
        winner       = first_of(request[b], request_count.one);
        winner_above = request_count.one << 1;
      end

      if (masked_count.two[NumPorts-1]) begin
        runner_up       = second_of(masked, masked_count);
        runner_up_above = masked_count.two << 1;
      end else if (masked_count.one[NumPorts-1]) begin
        runner_up       = first_of(rest, rest_count);
        runner_up_above = rest_count << 1;
      end else begin
        runner_up       = second_of(request[b], request_count);
        runner_up_above = request_count.two << 1;
      end
    end

    assign winner_reset    = (winner & in_reset) != '0;
    assign runner_up_reset = (runner_up & in_reset) != '0;
    assign grant[b]        = !winner_reset ? winner : runner_up_reset ? '0 : runner_up;

    // Valid is taken from the search's own counts rather than from the
    // grant, which keeps an OR over every port off the path into the
    // round-robin pointer.
    assign any_request     = request_count.one[NumPorts-1];
    assign two_requests    = request_count.two[NumPorts-1];
    assign new_valid_o[b]  = any_request && (!winner_reset || (two_requests && !runner_up_reset));
    assign admit[b]        = new_valid_o[b] && new_accept_i[b];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q <= '1;
      end else if (admit[b]) begin
        mask_q <= winner_reset ? runner_up_above : winner_above;
      end
    end

    // Candidate select
    always_comb begin
      sau_l2_breq_t pick;

      pick = '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (grant[b][p]) begin
          pick.port        = pick.port | PortW'(p);
          pick.tag         = pick.tag | head[p].tag;
          pick.op          = sau_l2_op_e'(pick.op | head[p].op);
          pick.addr        = pick.addr | head[p].addr;
          pick.size64      = pick.size64 | head[p].size64;
          pick.mask        = pick.mask | head[p].mask;
          pick.data        = pick.data | head[p].data;
          pick.keep        = pick.keep | head[p].keep;
          pick.status      = sau_l2_status_e'(pick.status | head[p].status);
          pick.drain_epoch = pick.drain_epoch | head[p].drain_epoch;
          pick.reset_epoch = pick.reset_epoch | reset_epoch_o[p];
        end
      end
      new_req_o[b] = pick;
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      pop[p] = 1'b0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        pop[p] = pop[p] || (grant[b][p] && new_accept_i[b]);
      end
      reserve_o[p]      = pop[p];
      reserve_line_o[p] = pop[p] && head_line[p];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Each bit flags one port or bank.
  logic [NumPorts-1:0] bad_pop;
  logic [NumPorts-1:0] bad_count;
  logic [NumPorts-1:0] bad_flags;
  logic [NumPorts-1:0] bad_flight;
  logic [NumPorts-1:0] bad_grant_bank;
  logic [NumBanks-1:0] bad_grant;
  logic [NumBanks-1:0] bad_held;
  logic [NumBanks-1:0] bad_port;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_check
    logic        [ NumBanks-1:0] granted;
    logic        [NumEpochs-1:0] flight_low;
    int unsigned                 used;
    logic        [ NumBanks-1:0] bank_flags;
    logic                        line_flag;
    logic                        ok_flag;

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign granted[b] = grant[b][p];
    end

    for (genvar e = 0; e < NumEpochs; e++) begin : g_epoch
      assign flight_low[e] = 32'(g_port[p].flight_q[e]) +
                             32'(g_port[p].admit_q && g_port[p].admit_epoch_q == e)
                           < 32'(g_port[p].done_count[e]);
    end

    assign used = $countones(g_port[p].queue_valid_q);
    assign bank_flags = g_port[p].head_valid ? NumBanks'(1) << bank_of(head[p].addr) : '0;
    assign line_flag = head[p].op == L2_READ_LINE;
    assign ok_flag = head[p].status == L2_ST_OK;

    assign bad_pop[p] = pop[p] && (!g_port[p].head_valid || in_reset[p]);
    assign bad_count[p] = (32'(g_port[p].count_q) > Depth) || (used != 32'(g_port[p].count_q));
    assign bad_flags[p] = (head_for_bank[p] != bank_flags)
                       || (head_eligible[p] != (head_for_bank[p] & ~head_held[p]))
                       || (g_port[p].head_valid && (head_line[p] != line_flag))
                       || (g_port[p].head_valid && (head_ok[p] != ok_flag));
    assign bad_flight[p] = flight_low != '0;
    assign bad_grant_bank[p] = !$onehot0(granted);
  end

  // The hold as the rule states it, from the compare stage's own hazard.
  // The registered copy is judged only where its inputs are known, because
  // the simulator of record starts the queue heads from unknown values.
  logic [NumPorts-1:0]               head_valid;
  logic [NumBanks-1:0][NumPorts-1:0] held_direct;
  logic [NumBanks-1:0]               bad_held_copy;

  for (genvar p = 0; p < NumPorts; p++) begin : g_head_valid
    assign head_valid[p] = g_port[p].head_valid;
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bad_held_copy[b] = 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        held_direct[b][p] =
            hazard_holds(hazard_i[b], head_ok[p], head_pair[p], head[p].addr[L2AddrW-1:LineOffW]);
        if (head_valid[p] && !$isunknown(
                {hazard_i[b], head_ok[p], head_pair[p], head[p].addr, head_held[p][b]}
            )) begin
          bad_held_copy[b] = bad_held_copy[b] || (head_held[p][b] != held_direct[b][p]);
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    assign bad_grant[b] = !$onehot0(
        grant[b]
    ) || ((grant[b] & ~request[b]) != '0) || ((grant[b] & in_reset) != '0) ||
        (((request[b] & ~in_reset) != '0) && (grant[b] == '0) &&
         !(g_bank[b].winner_reset && g_bank[b].runner_up_reset));
    assign bad_held[b] = (grant[b] & held_direct[b]) != '0;
    always_comb begin
      bad_port[b] = 1'b0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        bad_port[b] = bad_port[b] || (grant[b][p] && (new_req_o[b].port != PortW'(p)));
      end
      bad_port[b] = bad_port[b] || (new_valid_o[b] != (grant[b] != '0));
    end
  end

  assert property (bad_pop == '0)
  else $error("pop of an empty queue or of a port in reset: %h", bad_pop);

  assert property (bad_count == '0)
  else $error("queue count out of range: %h", bad_count);

  assert property (bad_flags == '0)
  else $error("registered head flags differ from the head entry: %h", $sampled(bad_flags));

  assert property (bad_flight == '0)
  else $error("request done that was not in flight: %h", bad_flight);

  assert property (bad_grant_bank == '0)
  else $error("port admitted by two banks in one cycle: %h", bad_grant_bank);

  // The grant equals a plain round robin over the ports out of reset,
  // except in the cycle that loses both of its leaders to a reset.
  logic [NumBanks-1:0] bad_order;

  for (genvar b = 0; b < NumBanks; b++) begin : g_order_check
    logic [NumPorts-1:0] eligible;
    logic [NumPorts-1:0] eligible_after;
    logic [NumPorts-1:0] expected;

    assign eligible = request[b] & ~in_reset;
    assign eligible_after = eligible & g_bank[b].mask_q;
    assign expected = (eligible_after != '0) ? lowest(eligible_after) : lowest(eligible);
    assign bad_order[b]   = (grant[b] != expected)
        && !(g_bank[b].winner_reset && g_bank[b].runner_up_reset);

    // Ports above the admitted one, by a plain prefix of the grant
    assert property (admit[b] |=> g_bank[b].mask_q == $past(prefix_count(grant[b]).one << 1))
    else $error("bank %0d round-robin pointer does not follow the admitted port", b);
  end

  assert property (bad_order == '0)
  else $error("bank grant differs from the round robin over ports out of reset: %h", bad_order);

  assert property (bad_grant == '0)
  else $error("bank arbiter grant not one-hot over its requests: %h", bad_grant);

  assert property (bad_held == '0)
  else $error("candidate admitted while held by the data hazard: %h", bad_held);

  assert property (bad_held_copy == '0)
  else
    $error(
        "registered hazard hold differs from the compare stage's hazard: %h",
        $sampled(
            bad_held_copy
        )
    );

  assert property (bad_port == '0)
  else $error("candidate valid without a grant or with another port: %h", bad_port);

  assert property ((req_valid_i & req_ready_o & in_reset) == '0)
  else $error("handshake on a port in reset");

  assert property ((reserve_o & ~req_rst_ni) == '0)
  else $error("reservation for a port in reset");

  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni |-> req_ready_o == '0)
  else $error("ready during the block reset");

  // Requests in flight per port and reset epoch, and handshakes since the
  // port entered its epoch, counted from the ports alone
  for (genvar p = 0; p < NumPorts; p++) begin : g_epoch_check
    int unsigned                   in_flight  [NumEpochs];
    logic                          handed;
    logic                          handshake;
    logic        [ResetEpochW-1:0] last_epoch;

    assign handshake = req_valid_i[p] && req_ready_o[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_flight  <= '{default: 0};
        handed     <= 1'b0;
        last_epoch <= '0;
      end else begin
        last_epoch <= reset_epoch_o[p];
        for (int unsigned e = 0; e < NumEpochs; e++) begin
          automatic int unsigned count = in_flight[e];

          if (reserve_o[p] && (reset_epoch_o[p] == ResetEpochW'(e))) begin
            count++;
          end
          for (int unsigned b = 0; b < NumBanks; b++) begin
            if (done_i[b].valid && (done_i[b].port == PortW'(p)) &&
                (done_i[b].reset_epoch == ResetEpochW'(e))) begin
              count--;
            end
          end
          in_flight[e] <= count;
        end
        handed <= ((reset_epoch_o[p] == last_epoch) && handed) || handshake;
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_props
    assert property (reserve_o[p] |-> room_i[p] >= (reserve_line_o[p] ? RoomW'(LineBeats) : RoomW'(1)))
    else $error("port %0d admitted without room for its response", p);

    assert property (!in_reset[p] |=> 32'(g_port[p].count_q) == $past(
        32'(g_port[p].count_q) + 32'(g_port[p].push) - 32'(pop[p])
    ))
    else $error("port %0d request lost or duplicated in its queue", p);

    assert property (in_reset[p] |=> g_port[p].count_q == '0 && g_port[p].queue_valid_q == '0)
    else $error("port %0d queue not emptied by its reset", p);

    assert property (in_reset[p] && !g_port[p].reset_seen_q |=> reset_epoch_o[p] == $past(
        reset_epoch_o[p]
    ) + ResetEpochW'($past(
        g_epoch_check[p].handed
    )))
    else $error("port %0d reset epoch moved against the handshakes of its epoch", p);

    assert property (!(in_reset[p] && !g_port[p].reset_seen_q) |=> $stable(reset_epoch_o[p]))
    else $error("port %0d reset epoch moved outside the first cycle of a reset", p);

    assert property ($changed(
        reset_epoch_o[p]
    ) |-> g_epoch_check[p].in_flight[reset_epoch_o[p]] == 0)
    else $error("port %0d entered a reset epoch with a request in flight", p);

    assert property (req_ready_o[p] |-> g_epoch_check[p].in_flight[reset_epoch_o[p]+1'b1] == 0)
    else $error("port %0d ready while the epoch after its own has a request in flight", p);

    assert property (g_port[p].head_valid && !pop[p] && !in_reset[p] |=> head[p] == $past(head[p]))
    else $error("port %0d head changed without a pop", p);
  end
`endif

endmodule
