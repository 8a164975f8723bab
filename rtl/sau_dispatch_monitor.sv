// ============================================================================
// sau_dispatch_monitor.sv
// Job dispatcher time fault, events and counters
// ============================================================================
module sau_dispatch_monitor
  import sau_dispatch_pkg::*;
#(
  parameter sau_dispatch_cfg_t Cfg = DispatchFullCfg,

  localparam int unsigned NumAcc      = Cfg.num_acc,
  localparam int unsigned Depth       = Cfg.event_fifo_depth,
  localparam int unsigned LevelW      = $clog2(Depth + 1),
  localparam int unsigned NumCounters = 5,
  localparam int unsigned FaultW      = 3
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Time step
  input  logic [TimeW-1:0] time_i,
  input  logic [TimeW-1:0] time_q_i,
  output logic             fault_o,

  // Events of the launch units and the ingress
  input sau_dispatch_mon_t mon_i[NumAcc],

  // Register controls
  input logic                     event_pop_i,
  input logic                     lost_clear_i,
  input logic [NumEventKinds-1:0] irq_clear_i,
  input logic [       FaultW-1:0] fault_clear_i,

  // Register view
  output sau_dispatch_event_t                     event_head_o,
  output logic                [       LevelW-1:0] event_level_o,
  output logic                [       CountW-1:0] counter_o     [NumAcc][NumCounters],
  output logic                [       CountW-1:0] lost_o,
  output logic                [NumEventKinds-1:0] irq_status_o,
  output logic                [       FaultW-1:0] fault_status_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned EventsPerAcc = 4;
  localparam int unsigned NumEvents = 1 + EventsPerAcc * NumAcc;
  localparam int unsigned LostNowW = $clog2(NumEvents + 1);
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned StampW = 32;

  localparam logic [PtrW-1:0] LastEntry = PtrW'(Depth - 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  // Counter order of the register map
  localparam int unsigned CntSubmitted = 0;
  localparam int unsigned CntStarted = 1;
  localparam int unsigned CntLate = 2;
  localparam int unsigned CntDropped = 3;
  localparam int unsigned CntReset = 4;

  // Event order within one accelerator, first written first
  localparam int unsigned EvtReset = 0;
  localparam int unsigned EvtStray = 1;
  localparam int unsigned EvtDrop = 2;
  localparam int unsigned EvtLate = 3;

  // Fault status bits
  localparam int unsigned FaultAny = 0;
  localparam int unsigned FaultBackward = 1;
  localparam int unsigned FaultForward = 2;

  if (NumAcc > (1 << AccW)) begin : g_bad_acc
    $error("sau_dispatch_monitor: num_acc exceeds the event's accelerator field");
  end

  function automatic logic [PtrW-1:0] next_entry(logic [PtrW-1:0] entry);
    return (entry == LastEntry) ? '0 : entry + PtrW'(1);
  endfunction

  // Bit i is set when any bit below i is set
  function automatic logic [NumEvents-1:0] any_below(logic [NumEvents-1:0] bits);
    logic [NumEvents-1:0] below;
    below = bits << 1;
    for (int unsigned shift = 1; shift < NumEvents; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return below;
  endfunction

  // Sum with a parallel-prefix carry of log depth, for operands that arrive
  // late from a port
  function automatic logic [TimeW:0] prefix_sum(logic [TimeW:0] a, logic [TimeW:0] b,
                                                logic carry_in);
    logic [TimeW:0] generate_bits;
    logic [TimeW:0] propagate_bits;
    logic [TimeW:0] carry;

    generate_bits    = a & b;
    propagate_bits   = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    carry            = generate_bits;
    for (int unsigned shift = 1; shift <= TimeW; shift = shift * 2) begin
      for (int i = TimeW; i >= int'(shift); i--) begin
        carry[i]          = carry[i] | (propagate_bits[i] & carry[i-shift]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-shift];
      end
    end
    return (a ^ b) ^ {carry[TimeW-1:0], carry_in};
  endfunction

  // Summed as a tree of pairs, so the count does not ripple through every
  // event
  function automatic logic [LostNowW-1:0] count_ones(logic [NumEvents-1:0] bits);
    logic [LostNowW-1:0] partial[NumEvents];
    for (int unsigned i = 0; i < NumEvents; i++) begin
      partial[i] = LostNowW'(bits[i]);
    end
    for (int unsigned span = 1; span < NumEvents; span = span * 2) begin
      for (int unsigned i = 0; i + span < NumEvents; i = i + 2 * span) begin
        partial[i] = partial[i] + partial[i+span];
      end
    end
    return partial[0];
  endfunction

  // ==========================================================================
  // Time step compare
  // ==========================================================================
  // The compare of cycle c takes T(c - 1) against T(c - 2). It is made a
  // cycle early on the time input and its register, and its result is
  // registered, because the fault blocks every offer load of its cycle and
  // has no time left for a 64-bit subtract. The compare is off until it
  // holds the step from T(R), two cycles after the reset.
  logic [    1:0] armed_q;
  logic [TimeW:0] step;
  logic           step_backward;
  logic           step_forward;
  logic           backward_step_q;
  logic           forward_step_q;
  logic           backward;

  assign step          = prefix_sum({1'b0, time_i}, ~{1'b0, time_q_i}, 1'b1);
  assign step_backward = step[TimeW];
  assign step_forward  = !step_backward && (step[TimeW-1:WindowBit] != '0);

  assign backward      = backward_step_q;
  assign fault_o       = armed_q[1] && (backward_step_q || forward_step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q         <= '0;
      backward_step_q <= 1'b0;
      forward_step_q  <= 1'b0;
    end else begin
      armed_q         <= {armed_q[0], 1'b1};
      backward_step_q <= step_backward;
      forward_step_q  <= step_forward;
    end
  end

  // Fault of the previous cycle, logged with the events of that cycle
  logic              fault_q;
  logic              backward_q;
  logic [StampW-1:0] fault_stamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else begin
      fault_q <= fault_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fault_o) begin
      backward_q    <= backward;
      fault_stamp_q <= time_q_i[StampW-1:0];
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  logic                [NumEvents-1:0] event_valid;
  sau_dispatch_event_t                 event_entry [NumEvents];

  always_comb begin
    event_valid[0]          = fault_q;
    event_entry[0]          = '0;
    event_entry[0].kind     = EVT_TIME_FAULT;
    event_entry[0].backward = backward_q;
    event_entry[0].data     = fault_stamp_q;
  end

  for (genvar a = 0; a < NumAcc; a++) begin : g_acc_event
    localparam int unsigned Base = 1 + EventsPerAcc * a;
    localparam logic [AccW-1:0] AccId = AccW'(a);

    always_comb begin
      event_valid[Base+EvtReset]        = mon_i[a].reset_ended != '0;
      event_entry[Base+EvtReset]        = '0;
      event_entry[Base+EvtReset].kind   = EVT_ACC_RESET;
      event_entry[Base+EvtReset].acc    = AccId;
      event_entry[Base+EvtReset].data   = StampW'(mon_i[a].reset_ended);

      event_valid[Base+EvtStray]        = mon_i[a].stray;
      event_entry[Base+EvtStray]        = '0;
      event_entry[Base+EvtStray].kind   = EVT_STRAY_DONE;
      event_entry[Base+EvtStray].acc    = AccId;
      event_entry[Base+EvtStray].handle = mon_i[a].stray_handle;
      event_entry[Base+EvtStray].data   = StampW'(mon_i[a].stray_code);

      event_valid[Base+EvtDrop]         = mon_i[a].dropped;
      event_entry[Base+EvtDrop]         = '0;
      event_entry[Base+EvtDrop].kind    = EVT_DROP;
      event_entry[Base+EvtDrop].acc     = AccId;
      event_entry[Base+EvtDrop].source  = mon_i[a].drop_source;
      event_entry[Base+EvtDrop].handle  = mon_i[a].drop_handle;
      event_entry[Base+EvtDrop].data    = StampW'(mon_i[a].drop_late_value);

      event_valid[Base+EvtLate]         = mon_i[a].late;
      event_entry[Base+EvtLate]         = '0;
      event_entry[Base+EvtLate].kind    = EVT_LATE_START;
      event_entry[Base+EvtLate].acc     = AccId;
      event_entry[Base+EvtLate].source  = mon_i[a].start_source;
      event_entry[Base+EvtLate].handle  = mon_i[a].start_handle;
      event_entry[Base+EvtLate].data    = StampW'(mon_i[a].late_value);
    end
  end

  // One write per cycle
  // The first event in the fixed order is written when the FIFO has room,
  // and every other event of the cycle is lost.
  logic                [    NumEvents-1:0] first;
  logic                                    room;
  logic                                    event_write;
  logic                [     LostNowW-1:0] event_count;
  logic                [     LostNowW-1:0] lost_now;
  sau_dispatch_event_t                     written;
  logic                [NumEventKinds-1:0] written_kind;

  logic                [       LevelW-1:0] count_q;
  logic                                    event_pop;

  assign event_pop   = event_pop_i && (count_q != '0);
  assign room        = (count_q != FullLevel) || event_pop;
  assign first       = event_valid & ~any_below(event_valid);
  assign event_count = count_ones(event_valid);
  assign event_write = room && (event_valid != '0);
  assign lost_now    = event_count - LostNowW'(event_write);

  always_comb begin
    written = '0;
    for (int unsigned i = 0; i < NumEvents; i++) begin
      written = written | ({$bits(sau_dispatch_event_t) {first[i]}} & event_entry[i]);
    end
  end

  always_comb begin
    for (int unsigned kind = 0; kind < NumEventKinds; kind++) begin
      written_kind[kind] = event_write && (written.kind == sau_dispatch_event_e'(kind + 1));
    end
  end

  // ==========================================================================
  // Event FIFO
  // ==========================================================================
  sau_dispatch_event_t            event_q  [Depth];
  logic                [PtrW-1:0] rd_ptr_q;
  logic                [PtrW-1:0] wr_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (event_pop) begin
        rd_ptr_q <= next_entry(rd_ptr_q);
      end
      if (event_write) begin
        wr_ptr_q <= next_entry(wr_ptr_q);
      end
      count_q <= count_q + LevelW'(event_write) - LevelW'(event_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_write) begin
      event_q[wr_ptr_q] <= written;
    end
  end

  assign event_head_o  = (count_q != '0) ? event_q[rd_ptr_q] : '0;
  assign event_level_o = count_q;

  // ==========================================================================
  // Lost events
  // ==========================================================================
  // A clear keeps the events lost in its own cycle.
  // The add is split above the width of one cycle's count. A carry out of
  // the low part is held for a cycle before the high part takes it, and the
  // count is read through a select of the high part and its increment, which
  // are both registers. The late write decision of an APB pop thus reaches
  // only the low part and one carry flop, never a carry chain.
  localparam int unsigned HighW = CountW - LostNowW;

  logic [LostNowW-1:0] lost_low_q;
  logic [   HighW-1:0] lost_high_q;
  logic [   HighW-1:0] lost_up_q;
  logic                lost_carry_q;
  logic [  LostNowW:0] lost_low_all;
  logic [  LostNowW:0] lost_low_less;
  logic [   HighW-1:0] lost_high;
  logic [   HighW-1:0] lost_up_next;
  logic [LostNowW-1:0] lost_low_d;
  logic                lost_carry;
  logic [  CountW-1:0] lost_count;

  assign lost_low_all  = {1'b0, lost_low_q} + (LostNowW + 1)'(event_count);
  assign lost_low_less = lost_low_all - (LostNowW + 1)'(1);
  assign lost_high     = lost_carry_q ? lost_up_q : lost_high_q;
  assign lost_up_next  = lost_carry_q ? lost_up_q + HighW'(1) : lost_up_q;
  assign lost_count    = {lost_high, lost_low_q};

  always_comb begin
    if (event_write) begin
      lost_low_d = lost_low_less[LostNowW-1:0];
      lost_carry = lost_low_less[LostNowW];
    end else begin
      lost_low_d = lost_low_all[LostNowW-1:0];
      lost_carry = lost_low_all[LostNowW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_low_q   <= '0;
      lost_high_q  <= '0;
      lost_up_q    <= HighW'(1);
      lost_carry_q <= 1'b0;
    end else if (lost_clear_i) begin
      lost_low_q   <= lost_now;
      lost_high_q  <= '0;
      lost_up_q    <= HighW'(1);
      lost_carry_q <= 1'b0;
    end else begin
      lost_low_q   <= lost_low_d;
      lost_high_q  <= lost_high;
      lost_up_q    <= lost_up_next;
      lost_carry_q <= lost_carry;
    end
  end

  assign lost_o = lost_count;

  // ==========================================================================
  // Interrupt and fault status
  // ==========================================================================
  // A set and a clear of one bit in the same cycle leave the bit set.
  logic [NumEventKinds-1:0] irq_status_q;
  logic [       FaultW-1:0] fault_status_q;
  logic [       FaultW-1:0] fault_set;

  assign fault_set[FaultAny]      = fault_q;
  assign fault_set[FaultBackward] = fault_q && backward_q;
  assign fault_set[FaultForward]  = fault_q && !backward_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q   <= '0;
      fault_status_q <= '0;
    end else begin
      irq_status_q   <= (irq_status_q & ~irq_clear_i) | written_kind;
      fault_status_q <= (fault_status_q & ~fault_clear_i) | fault_set;
    end
  end

  assign irq_status_o   = irq_status_q;
  assign fault_status_o = fault_status_q;

  // ==========================================================================
  // Counters
  // ==========================================================================
  for (genvar a = 0; a < NumAcc; a++) begin : g_acc_count
    logic [CountW-1:0] count_inc[NumCounters];
    logic [CountW-1:0] counter_q[NumCounters];

    assign count_inc[CntSubmitted] = CountW'(mon_i[a].submitted);
    assign count_inc[CntStarted]   = CountW'(mon_i[a].started);
    assign count_inc[CntLate]      = CountW'(mon_i[a].late);
    assign count_inc[CntDropped]   = CountW'(mon_i[a].dropped);
    assign count_inc[CntReset]     = CountW'(mon_i[a].reset_ended);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned c = 0; c < NumCounters; c++) begin
          counter_q[c] <= '0;
        end
      end else begin
        for (int unsigned c = 0; c < NumCounters; c++) begin
          counter_q[c] <= counter_q[c] + count_inc[c];
        end
      end
    end

    assign counter_o[a] = counter_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [NumAcc-1:0] late_unstarted;

  for (genvar a = 0; a < NumAcc; a++) begin : g_check_acc
    assign late_unstarted[a] = mon_i[a].late && !mon_i[a].started;
  end

  // verilog_format: off
  a_lost_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lost_up_q == lost_high_q + HighW'(1))
  else $error("held increment of the lost count out of step");

  a_event_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_write |-> (count_q != FullLevel) || event_pop)
  else $error("event written into a full FIFO");

  a_event_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_pop |-> count_q != '0)
  else $error("event FIFO popped while empty");

  a_event_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullLevel)
  else $error("event FIFO level %0d above its depth", count_q);

  a_event_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(first) && (event_write == (room && (first != '0))))
  else $error("more than one event chosen for the FIFO");

  a_event_accounting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(lost_now) + 32'(event_write) == $countones(event_valid))
  else $error("events of one cycle neither written nor counted lost");

  a_late_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_unstarted == '0)
  else $error("late start without a start: %h", late_unstarted);
  // verilog_format: on
`endif

endmodule
