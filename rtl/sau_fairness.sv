// ============================================================================
// sau_fairness.sv
// Wait and hold limits, event records and event FIFO
// ============================================================================
module sau_fairness
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg = SauClusterCfg,

  localparam int unsigned NumReq     = Cfg.num_req,
  localparam int unsigned NumLocks   = Cfg.num_locks,
  localparam int unsigned NumClasses = Cfg.num_classes,
  localparam int unsigned LevelW     = $clog2(Cfg.event_fifo_depth + 1),
  localparam int unsigned LimitW     = 32,
  localparam int unsigned CountW     = 32,
  localparam int unsigned LengthW    = 32,
  localparam int unsigned ClassW     = 2
) (
  input logic              clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input logic [StampW-1:0] stamp_i,

  // Registered tables
  input sau_wait_entry_t [  NumReq-1:0] wait_entry_i,
  // The next-ticket counter is not timed.
  /* verilator lint_off UNUSEDSIGNAL */
  input sau_lock_entry_t [NumLocks-1:0] lock_table_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Limits
  input logic [  NumLocks-1:0][ClassW-1:0] class_map_i,
  input logic [NumClasses-1:0][LimitW-1:0] wait_limit_i,
  input logic [NumClasses-1:0][LimitW-1:0] hold_limit_i,

  // Starvation flag
  output logic starve_o,

  // Event FIFO head
  output logic               event_valid_o,
  output logic [LockIdW-1:0] event_lock_o,
  output logic [TicketW-1:0] event_ticket_o,
  output logic [ ReqIdW-1:0] event_req_o,
  output logic               event_hold_o,
  output logic [LengthW-1:0] event_length_o,
  input  logic               event_pop_i,
  output logic [ LevelW-1:0] event_level_o,

  // Counters
  output logic                              event_logged_o,
  output logic [NumClasses-1:0][CountW-1:0] class_events_o,
  output logic [    CountW-1:0]             reflagged_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NumItems = NumReq + NumLocks;
  localparam int unsigned Depth = Cfg.event_fifo_depth;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned LockSelW = $clog2(NumLocks);
  localparam int unsigned GroupSize = 16;
  localparam int unsigned NumGroups = (NumItems + GroupSize - 1) / GroupSize;
  localparam int unsigned PaddedItems = NumGroups * GroupSize;
  localparam int unsigned HalfW = StampW / 2;

  // Counter lanes: one per class, then the reflags
  localparam int unsigned NumLanes = NumClasses + 1;
  localparam int unsigned ReflagLane = NumClasses;
  localparam int unsigned SliceSize = 32;
  localparam int unsigned NumSlices = (NumItems + SliceSize - 1) / SliceSize;
  localparam int unsigned PaddedSlices = NumSlices * SliceSize;
  localparam int unsigned SliceTree = 1 << $clog2(NumSlices);
  localparam int unsigned PartW = $clog2(SliceSize + 1);
  localparam int unsigned TotalW = $clog2(NumItems + 1);
  localparam int unsigned CountLowW = TotalW + 1;

  typedef logic [StampW-1:0] stamp_t;
  typedef logic [LengthW-1:0] length_t;
  typedef logic [ClassW-1:0] class_t;

  typedef struct packed {
    logic               hold;
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
    logic [ReqIdW-1:0]  req_id;
    length_t            length;
  } event_t;

  typedef struct packed {
    logic [LockIdW-1:0] lock;
    logic [TicketW-1:0] ticket;
    length_t            length;
  } wait_record_t;

  typedef struct packed {
    logic [TicketW-1:0] ticket;
    logic [ReqIdW-1:0]  owner;
    length_t            length;
  } hold_record_t;

  // ==========================================================================
  // Configuration checks
  // ==========================================================================
  if (NumClasses != (1 << ClassW)) begin : g_class_check
    $error("num_classes %0d does not match the %0d-bit class map", NumClasses, ClassW);
  end

  if (NumLocks < 2 || NumLocks > (1 << LockIdW)) begin : g_lock_check
    $error("num_locks %0d does not fit the lock field", NumLocks);
  end

  if (NumReq > (1 << ReqIdW)) begin : g_req_check
    $error("num_req %0d does not fit the requester field", NumReq);
  end

  if (Depth < 1) begin : g_depth_check
    $error("event_fifo_depth must be at least one");
  end

  if (SliceSize != (1 << (PartW - 1))) begin : g_slice_check
    $error("counter slice size %0d is not a power of two", SliceSize);
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Balanced adder trees
  function automatic logic [PartW-1:0] slice_count(logic [SliceSize-1:0] bits);
    logic [SliceSize-1:0][PartW-1:0] level;

    for (int unsigned i = 0; i < SliceSize; i++) begin
      level[i] = PartW'(bits[i]);
    end
    for (int unsigned span = SliceSize >> 1; span > 0; span = span >> 1) begin
      for (int unsigned i = 0; i < span; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  function automatic logic [TotalW-1:0] slice_total(logic [NumSlices-1:0][PartW-1:0] parts);
    logic [SliceTree-1:0][TotalW-1:0] level;

    level = '0;
    for (int unsigned i = 0; i < NumSlices; i++) begin
      level[i] = TotalW'(parts[i]);
    end
    for (int unsigned span = SliceTree >> 1; span > 0; span = span >> 1) begin
      for (int unsigned i = 0; i < span; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  // Counter plus a lane total. The carry of the low add selects the upper
  // part as it is or incremented from the counter register.
  function automatic logic [CountW-1:0] count_add(logic [CountW-1:0] count,
                                                  logic [TotalW-1:0] total);
    logic [         CountLowW:0] low;
    logic [CountW-CountLowW-1:0] high;

    low  = {1'b0, count[CountLowW-1:0]} + (CountLowW + 1)'(total);
    high = count[CountW-1:CountLowW];
    return {low[CountLowW] ? high + 1'b1 : high, low[CountLowW-1:0]};
  endfunction

  function automatic logic [GroupSize-1:0] lowest_member(logic [GroupSize-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [NumGroups-1:0] lowest_group(logic [NumGroups-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  // Difference of two stamps with its borrow. The upper half is formed for
  // both borrows of the lower half at once, because synthesis otherwise
  // builds the cheapest ripple chain across all 32 bits.
  function automatic logic [StampW:0] split_subtract(stamp_t minuend, stamp_t subtrahend);
    logic [HalfW:0] low;
    logic [HalfW:0] high;
    logic [HalfW:0] high_less;

    low       = {1'b0, minuend[HalfW-1:0]} - {1'b0, subtrahend[HalfW-1:0]};
    high      = {1'b0, minuend[StampW-1:HalfW]} - {1'b0, subtrahend[StampW-1:HalfW]};
    high_less = {1'b0, minuend[StampW-1:HalfW]} + {1'b1, ~subtrahend[StampW-1:HalfW]};
    return {low[HalfW] ? high_less : high, low[HalfW-1:0]};
  endfunction

  // Bound at or after a start, with the halves compared side by side,
  // because synthesis otherwise chains the compare through all 32 bits
  // behind the class select of the bound.
  function automatic logic bound_reached(stamp_t bound, stamp_t start);
    logic low_reached;
    logic high_equal;
    logic high_after;

    low_reached = bound[HalfW-1:0] >= start[HalfW-1:0];
    high_equal  = bound[StampW-1:HalfW] == start[StampW-1:HalfW];
    high_after  = bound[StampW-1:HalfW] > start[StampW-1:HalfW];
    return high_after || (high_equal && low_reached);
  endfunction

  // ==========================================================================
  // Class map
  // ==========================================================================
  // The class of a flag is taken from the map of the cycle before it.
  logic [NumLocks-1:0][ClassW-1:0] class_map_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_map_q <= '0;
    end else begin
      class_map_q <= class_map_i;
    end
  end

  // ==========================================================================
  // Wait timing
  // ==========================================================================
  // Every wait counts its own length, which the record takes as it is. Each
  // class is compared a cycle ahead against the limit register itself, so
  // the class lookup of the flag cycle stays off the compare.
  logic    [NumReq-1:0]                 waiting;
  logic    [NumReq-1:0]                 wait_flag;
  class_t  [NumReq-1:0]                 wait_class;
  logic    [NumReq-1:0]                 wait_flagged_q;
  logic    [NumReq-1:0][NumClasses-1:0] wait_pre_q;
  length_t [NumReq-1:0]                 wait_length_q;

  for (genvar r = 0; r < NumReq; r++) begin : g_wait
    logic [NumClasses-1:0] pre_d;

    assign waiting[r] = wait_entry_i[r].state == WAIT_WAITING;

    // A wait that starts in the next cycle is one cycle long there and
    // passes only a zero limit.
    always_comb begin
      for (int unsigned k = 0; k < NumClasses; k++) begin
        if (waiting[r]) begin
          pre_d[k] = wait_length_q[r] >= wait_limit_i[k];
        end else begin
          pre_d[k] = wait_limit_i[k] == '0;
        end
      end
    end

    // The count wraps only after the wait has been flagged.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_length_q[r]  <= '0;
        wait_pre_q[r]     <= '0;
        wait_flagged_q[r] <= 1'b0;
      end else begin
        wait_length_q[r]  <= waiting[r] ? wait_length_q[r] + 1'b1 : length_t'(1);
        wait_pre_q[r]     <= pre_d;
        wait_flagged_q[r] <= waiting[r] && (wait_flagged_q[r] || wait_flag[r]);
      end
    end

    assign wait_class[r] = class_map_q[wait_entry_i[r].lock[LockSelW-1:0]];
    assign wait_flag[r]  = waiting[r] && wait_pre_q[r][wait_class[r]] && !wait_flagged_q[r];
  end

  // ==========================================================================
  // Hold bounds
  // ==========================================================================
  // Each class forms stamp - limit of the cycle before the flag cycle. A hold
  // has passed its limit once its start lies at or before that bound. The
  // borrow tells that the bound lies before the last wrap of the stamp. Every
  // lock registers the bound of its class under the map of that cycle, so
  // the wide spread of the class bounds to all locks stays off the compare.
  stamp_t [NumClasses-1:0] hold_bound;
  logic   [NumClasses-1:0] hold_bound_wrap;
  stamp_t [  NumLocks-1:0] lock_bound_q;
  logic   [  NumLocks-1:0] lock_bound_wrap_q;
  logic                    stamp_zero;

  assign stamp_zero = stamp_i == '0;

  always_comb begin
    for (int unsigned k = 0; k < NumClasses; k++) begin
      {hold_bound_wrap[k], hold_bound[k]} = split_subtract(stamp_i, hold_limit_i[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_bound_q      <= '0;
      lock_bound_wrap_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLocks; l++) begin
        lock_bound_q[l]      <= hold_bound[class_map_i[l]];
        lock_bound_wrap_q[l] <= hold_bound_wrap[class_map_i[l]];
      end
    end
  end

  // ==========================================================================
  // Hold timing
  // ==========================================================================
  logic [NumLocks-1:0] held;
  logic [NumLocks-1:0] hold_flag;
  logic [NumLocks-1:0] hold_wrap_q;
  logic [NumLocks-1:0] hold_flagged_q;

  for (genvar l = 0; l < NumLocks; l++) begin : g_hold
    stamp_t bound;
    logic   bound_wrap;
    logic   start_passed;
    logic   reached;

    assign held[l]    = lock_table_i[l].state == LOCK_HELD;
    assign bound      = lock_bound_q[l];
    assign bound_wrap = lock_bound_wrap_q[l];

    // The start and the bound compare directly when both or neither lie
    // before a wrap. Otherwise only a start before the wrap has passed.
    assign start_passed = bound_reached(bound, lock_table_i[l].hold_start);
    assign reached      = (hold_wrap_q[l] == bound_wrap) ? start_passed : hold_wrap_q[l];

    // Wrap of the stamp since the grant, up to this cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_wrap_q[l]    <= 1'b0;
        hold_flagged_q[l] <= 1'b0;
      end else begin
        hold_wrap_q[l]    <= held[l] && (hold_wrap_q[l] || stamp_zero);
        hold_flagged_q[l] <= held[l] && (hold_flagged_q[l] || hold_flag[l]);
      end
    end

    assign hold_flag[l] = held[l] && reached && !hold_flagged_q[l];
  end

  // ==========================================================================
  // Starvation flag
  // ==========================================================================
  logic [NumItems-1:0] flag;
  logic                starve_q;

  assign flag = {hold_flag, wait_flag};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= 1'b0;
    end else begin
      starve_q <= |flag;
    end
  end

  assign starve_o = starve_q;

  // ==========================================================================
  // Event records
  // ==========================================================================
  // Items are numbered waits first, then locks, which is the FIFO order.
  logic [NumItems-1:0] pending_q;
  logic [NumItems-1:0] picked;
  logic [NumItems-1:0] capture;
  logic [NumItems-1:0] reflag;

  assign capture = flag & ~pending_q;
  assign reflag  = flag & pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~picked) | capture;
    end
  end

  wait_record_t [  NumReq-1:0] wait_record_q;
  hold_record_t [NumLocks-1:0] hold_record_q;

  // A record follows its wait or hold while it is not pending, so its load
  // does not wait for the flag compare. It keeps the values of the flag
  // cycle because the pending bit is set at the end of that cycle.
  for (genvar r = 0; r < NumReq; r++) begin : g_wait_record
    always_ff @(posedge clk_i) begin
      if (!pending_q[r]) begin
        wait_record_q[r].lock   <= wait_entry_i[r].lock;
        wait_record_q[r].ticket <= wait_entry_i[r].ticket;
        wait_record_q[r].length <= wait_length_q[r];
      end
    end
  end

  for (genvar l = 0; l < NumLocks; l++) begin : g_hold_record
    length_t length;

    assign length = length_t'(split_subtract(stamp_i, lock_table_i[l].hold_start));

    always_ff @(posedge clk_i) begin
      if (!pending_q[NumReq+l]) begin
        hold_record_q[l].ticket <= lock_table_i[l].serving;
        hold_record_q[l].owner  <= lock_table_i[l].owner;
        hold_record_q[l].length <= length;
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  // A flag of cycle c is counted at the end of c + 2. The lane vectors are
  // registered in c and counted in c + 1, which keeps the popcount of all
  // items off both the flag compare and the 32-bit add.
  logic [NumLanes-1:0][NumItems-1:0] lane_flag;
  logic [NumLanes-1:0][NumItems-1:0] lane_flag_q;

  for (genvar k = 0; k < NumClasses; k++) begin : g_lane
    for (genvar r = 0; r < NumReq; r++) begin : g_wait
      assign lane_flag[k][r] = capture[r] && (wait_class[r] == class_t'(k));
    end
    for (genvar l = 0; l < NumLocks; l++) begin : g_hold
      assign lane_flag[k][NumReq+l] = capture[NumReq+l] && (class_map_q[l] == class_t'(k));
    end
  end

  assign lane_flag[ReflagLane] = reflag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_flag_q <= '0;
    end else begin
      lane_flag_q <= lane_flag;
    end
  end

  // Lane totals
  logic [NumLanes-1:0][TotalW-1:0] lane_total_q;

  for (genvar k = 0; k < NumLanes; k++) begin : g_part
    logic [PaddedSlices-1:0]            padded;
    logic [   NumSlices-1:0][PartW-1:0] part_sum;

    assign padded = PaddedSlices'(lane_flag_q[k]);

    always_comb begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        part_sum[s] = slice_count(padded[s*SliceSize+:SliceSize]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_total_q[k] <= '0;
      end else begin
        lane_total_q[k] <= slice_total(part_sum);
      end
    end
  end

  // Counter add
  logic [    CountW-1:0]             reflagged_q;
  logic [NumClasses-1:0][CountW-1:0] class_events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reflagged_q    <= '0;
      class_events_q <= '0;
    end else begin
      reflagged_q <= count_add(reflagged_q, lane_total_q[ReflagLane]);
      for (int unsigned k = 0; k < NumClasses; k++) begin
        class_events_q[k] <= count_add(class_events_q[k], lane_total_q[k]);
      end
    end
  end

  assign reflagged_o    = reflagged_q;
  assign class_events_o = class_events_q;

  // ==========================================================================
  // Record pick
  // ==========================================================================
  // Two levels: the lowest member of every group of sixteen and the lowest
  // group are found side by side, and the record mux follows the same split.
  logic   [PaddedItems-1:0]                pending_padded;
  event_t [PaddedItems-1:0]                item_event;
  logic   [  NumGroups-1:0][GroupSize-1:0] member_first;
  logic   [  NumGroups-1:0]                group_any;
  logic   [  NumGroups-1:0]                group_first;
  event_t [  NumGroups-1:0]                group_event;
  logic                                    any_pending;
  event_t                                  picked_event;
  logic                                    push;

  assign pending_padded = PaddedItems'(pending_q);

  for (genvar r = 0; r < NumReq; r++) begin : g_wait_view
    assign item_event[r].hold   = 1'b0;
    assign item_event[r].lock   = wait_record_q[r].lock;
    assign item_event[r].ticket = wait_record_q[r].ticket;
    assign item_event[r].req_id = ReqIdW'(r);
    assign item_event[r].length = wait_record_q[r].length;
  end

  for (genvar l = 0; l < NumLocks; l++) begin : g_hold_view
    assign item_event[NumReq+l].hold   = 1'b1;
    assign item_event[NumReq+l].lock   = LockIdW'(l);
    assign item_event[NumReq+l].ticket = hold_record_q[l].ticket;
    assign item_event[NumReq+l].req_id = hold_record_q[l].owner;
    assign item_event[NumReq+l].length = hold_record_q[l].length;
  end

  for (genvar i = NumItems; i < PaddedItems; i++) begin : g_pad_view
    assign item_event[i] = '0;
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    logic [GroupSize-1:0] members;

    assign members         = pending_padded[g*GroupSize+:GroupSize];
    assign group_any[g]    = |members;
    assign member_first[g] = lowest_member(members);

    always_comb begin
      group_event[g] = '0;
      for (int unsigned m = 0; m < GroupSize; m++) begin
        if (member_first[g][m]) begin
          group_event[g] = group_event[g] | item_event[g*GroupSize+m];
        end
      end
    end
  end

  for (genvar i = 0; i < NumItems; i++) begin : g_picked
    assign picked[i] = push && group_first[i/GroupSize] && member_first[i/GroupSize][i%GroupSize];
  end

  assign any_pending = |group_any;
  assign group_first = lowest_group(group_any);

  always_comb begin
    picked_event = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (group_first[g]) begin
        picked_event = picked_event | group_event[g];
      end
    end
  end

  // ==========================================================================
  // Event FIFO
  // ==========================================================================
  // Room is judged on the level at the start of the cycle, so a pop frees
  // its entry for the next cycle only.
  logic                pop;
  logic   [  PtrW-1:0] write_ptr_q;
  logic   [  PtrW-1:0] read_ptr_q;
  logic   [LevelW-1:0] level_q;
  event_t [ Depth-1:0] fifo_q;
  event_t              head;

  assign push = any_pending && (level_q != LevelW'(Depth));
  assign pop  = event_pop_i && (level_q != '0);

  function automatic logic [PtrW-1:0] ptr_next(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= ptr_next(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= ptr_next(read_ptr_q);
      end
      if (push && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (pop && !push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_q[write_ptr_q] <= picked_event;
    end
  end

  // An empty FIFO shows a zero head.
  assign head = (level_q != '0) ? fifo_q[read_ptr_q] : '0;

  assign event_valid_o  = level_q != '0;
  assign event_lock_o   = head.lock;
  assign event_ticket_o = head.ticket;
  assign event_req_o    = head.req_id;
  assign event_hold_o   = head.hold;
  assign event_length_o = head.length;
  assign event_level_o  = level_q;
  assign event_logged_o = push;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // FIFO
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= LevelW'(Depth))
  else $error("event FIFO level %0d above its depth", level_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (level_q == LevelW'(Depth)) && !pop |=> level_q == LevelW'(Depth))
  else $error("event FIFO level changed while full and not popped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> level_q < LevelW'(Depth))
  else $error("event FIFO written while full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    picked
  ) && ((picked & ~pending_q) == '0))
  else $error("record pick is not one pending record");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> $onehot(picked))
  else $error("event FIFO written without a picked record");

  // Records
  assert property (@(posedge clk_i) disable iff (!rst_ni) (capture & pending_q) == '0)
  else $error("event record overwritten while pending");

  // Starvation flag
  assert property (@(posedge clk_i) disable iff (!rst_ni) starve_o |-> $past(|flag))
  else $error("starve_o without a flag in the cycle before");

  // Counter pipeline: every flag lands in exactly one lane, a slice sum
  // never exceeds its items, and each counter moves at the end of c + 2 by
  // the flags of its lane in c.
  logic [NumItems-1:0]             lane_any;
  logic [NumLanes-1:0][CountW-1:0] lane_count;

  assign lane_count = {reflagged_q, class_events_q};

  always_comb begin
    lane_any = '0;
    for (int unsigned k = 0; k < NumLanes; k++) begin
      lane_any = lane_any | lane_flag_q[k];
    end
  end

  // verilog_format: off
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $past(rst_ni) |->
                   lane_any == $past(flag) && $countones(lane_flag_q) == $countones(lane_any))
  else $error("lane vectors do not hold each flag once");
  // verilog_format: on

  for (genvar k = 0; k < NumLanes; k++) begin : g_lane_check
    for (genvar s = 0; s < NumSlices; s++) begin : g_slice
      localparam int unsigned Members = (s == NumSlices - 1) ? NumItems - s * SliceSize : SliceSize;

      assert property (@(posedge clk_i) disable iff (!rst_ni) g_part[k].part_sum[s] <= PartW'(Members))
      else $error("slice sum %0d of lane %0d above its %0d items", g_part[k].part_sum[s], k, Members);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_total_q[k] <= TotalW'(NumItems))
    else $error("lane %0d total %0d above its %0d items", k, lane_total_q[k], NumItems);

    // verilog_format: off
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lane_count[k] - $past(lane_count[k]) <= CountW'(NumItems))
    else $error("counter of lane %0d went back to %0d", k, lane_count[k]);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     $past(rst_ni) && $past(rst_ni, 2) && $past(rst_ni, 3) |->
                     lane_count[k] - $past(lane_count[k]) ==
                     CountW'($past($countones(lane_flag[k]), 3)))
    else $error("counter of lane %0d is %0d, off its flags", k, lane_count[k]);
    // verilog_format: on
  end

  // Inputs: an item keeps its identity while it lasts. A hold handed over
  // without a cycle out of HELD would be timed as one hold.
  for (genvar r = 0; r < NumReq; r++) begin : g_wait_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wait_flag[r] |=> !wait_flag[r] until !waiting[r])
    else $error("wait of requester %0d flagged twice", r);

    assert property (@(posedge clk_i) disable iff (!rst_ni) waiting[r] && $past(
      waiting[r]
    ) |-> (wait_entry_i[r].lock == $past(
      wait_entry_i[r].lock
    )) && (wait_entry_i[r].ticket == $past(
      wait_entry_i[r].ticket
    )))
    else $error("wait entry of requester %0d changed while WAITING", r);
  end

  for (genvar l = 0; l < NumLocks; l++) begin : g_hold_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     hold_flag[l] |=> !hold_flag[l] until !held[l])
    else $error("hold of lock %0d flagged twice", l);

    assert property (@(posedge clk_i) disable iff (!rst_ni) held[l] && $past(
      held[l]
    ) |-> lock_table_i[l].hold_start == $past(
      lock_table_i[l].hold_start
    ))
    else $error("lock %0d changed its hold start while HELD", l);
  end
`endif

endmodule
