// ============================================================================
// sau_dispatch_ingress.sv
// Job dispatcher request stages and job slot pool
// ============================================================================
module sau_dispatch_ingress
  import sau_dispatch_pkg::*;
#(
  parameter sau_dispatch_cfg_t Cfg   = DispatchFullCfg,
  parameter type               req_t = sau_dispatch_req_t,

  localparam int unsigned NumSrc     = Cfg.num_src,
  localparam int unsigned NumAcc     = Cfg.num_acc,
  localparam int unsigned Jobs       = Cfg.jobs_per_acc,
  localparam int unsigned SymEntries = Cfg.sym_entries,
  localparam int unsigned LevelW     = SlotW + 1,
  localparam int unsigned FifoLevelW = $clog2(Cfg.rsp_fifo_depth + 1)
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Request channel
  input  logic req_valid_i,
  output logic req_ready_o,
  input  req_t req_i,

  // Shared state
  input logic [  KeyW-1:0] time_now_key_i,
  input logic [ TimeW-1:0] time_q_i,
  input logic [NumSrc-1:0] src_reset_i,

  // Registers
  input logic [    NumAcc-1:0] acc_enable_i,
  input logic [HsfCyclesW-1:0] hsf_cycles_i,
  input logic [      HsfW-1:0] hsf_count_i,
  input logic [ SymCountW-1:0] sym_count_i,
  input logic [ SymStartW-1:0] sym_start_i [SymEntries],

  // Response FIFO
  input logic [FifoLevelW-1:0] rsp_fifo_level_i,

  // Transfers to the units
  output sau_dispatch_probe_t   probe_o,
  output sau_dispatch_exec_t    exec_o,
  output sau_dispatch_word_wr_t word_wr_o,
  output sau_dispatch_rsp_wr_t  rsp_wr_o,

  // Slot releases
  input logic [NumAcc-1:0]           exec_removed_i,
  input logic [NumAcc-1:0][Jobs-1:0] free_i,

  // Job slot pool
  output logic [  GenW-1:0] slot_gen_o  [NumAcc][Jobs],
  output logic [  SrcW-1:0] slot_src_o  [NumAcc][Jobs],
  output logic [  TagW-1:0] slot_tag_o  [NumAcc][Jobs],
  output logic [LevelW-1:0] live_count_o[NumAcc],

  // Monitor
  output logic [NumAcc-1:0] submitted_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned InFlight = 4;
  localparam int unsigned RoomW = $clog2(Cfg.rsp_fifo_depth + InFlight + 1);
  localparam int unsigned HighW = TimeW - KeyW;
  localparam int unsigned SrcSpan = 1 << SrcW;
  localparam int unsigned AccSpan = 1 << ReqAccW;
  localparam int unsigned RemovedW = 1 << AccW;

  localparam logic [KeyW-1:0] MinLead = KeyW'(Cfg.min_lead);

  if (NumSrc > SrcSpan) begin : g_bad_src
    $error("sau_dispatch_ingress: num_src exceeds the source field");
  end

  if (NumAcc > RemovedW) begin : g_bad_acc
    $error("sau_dispatch_ingress: num_acc exceeds the handle's accelerator field");
  end

  if (Jobs > (1 << SlotW)) begin : g_bad_jobs
    $error("sau_dispatch_ingress: jobs_per_acc exceeds the handle's slot field");
  end

  if (SymEntries > (1 << SymW)) begin : g_bad_sym
    $error("sau_dispatch_ingress: sym_entries exceeds the symbol field");
  end

  if ($bits(req_t) != $bits(sau_dispatch_req_t)) begin : g_bad_req_t
    $error("sau_dispatch_ingress: req_t differs in width from the request");
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Sum with a parallel-prefix carry of log depth, for the sums of the
  // symbol product and the lead, where a ripple carry would not fit its stage
  function automatic logic [KeyW:0] prefix_sum(logic [KeyW:0] a, logic [KeyW:0] b, logic carry_in);
    logic [KeyW:0] generate_bits;
    logic [KeyW:0] propagate_bits;
    logic [KeyW:0] carry;

    generate_bits    = a & b;
    propagate_bits   = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    carry            = generate_bits;
    for (int unsigned shift = 1; shift <= KeyW; shift = shift * 2) begin
      for (int i = KeyW; i >= int'(shift); i--) begin
        carry[i]          = carry[i] | (propagate_bits[i] & carry[i-shift]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-shift];
      end
    end
    return (a ^ b) ^ {carry[KeyW-1:0], carry_in};
  endfunction

  // Bit i is set when any bit below i is set, as a prefix OR of log depth
  function automatic logic [2*Jobs-1:0] any_below(logic [2*Jobs-1:0] bits);
    logic [2*Jobs-1:0] below;

    below = bits << 1;
    for (int unsigned shift = 1; shift < 2 * Jobs; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return below;
  endfunction

  function automatic logic [SlotW-1:0] slot_index(logic [Jobs-1:0] onehot);
    logic [SlotW-1:0] index;

    index = '0;
    for (int unsigned s = 0; s < Jobs; s++) begin
      if (onehot[s]) begin
        index |= SlotW'(s);
      end
    end
    return index;
  endfunction

  function automatic logic [LevelW-1:0] count_ones(logic [Jobs-1:0] bits);
    logic [LevelW-1:0] total;

    total = '0;
    for (int unsigned s = 0; s < Jobs; s++) begin
      total += LevelW'(bits[s]);
    end
    return total;
  endfunction

  // Vectors widened to the full field range, so any field value selects a bit
  logic [ SrcSpan-1:0] src_reset_all;
  logic [ AccSpan-1:0] acc_enable_all;
  logic [RemovedW-1:0] removed_all;

  always_comb begin
    src_reset_all              = '0;
    src_reset_all[NumSrc-1:0]  = src_reset_i;
    acc_enable_all             = '0;
    acc_enable_all[NumAcc-1:0] = acc_enable_i;
    removed_all                = '0;
    removed_all[NumAcc-1:0]    = exec_removed_i;
  end

  // ==========================================================================
  // Stage contents
  // ==========================================================================
  typedef struct packed {
    logic [SrcW-1:0]      source;
    logic [TagW-1:0]      tag;
    logic                 cancel;
    sau_dispatch_status_e status;
    logic [AccW-1:0]      acc;
    logic                 drop_late;
    logic [FrameLoW-1:0]  frame;
    logic [CycleW-1:0]    base;
    logic [SymStartW-1:0] symbol;
    logic [OffsetW-1:0]   offset;
    logic [WordW-1:0]     word;
  } stage2_t;

  typedef struct packed {
    logic [SrcW-1:0]      source;
    logic [TagW-1:0]      tag;
    logic                 cancel;
    sau_dispatch_status_e status;
    logic [AccW-1:0]      acc;
    logic                 drop_late;
    logic [KeyW-1:0]      key;
    logic [KeyW:0]        lead;
    logic [WordW-1:0]     word;
  } stage3_t;

  typedef struct packed {
    logic [SrcW-1:0]      source;
    logic [TagW-1:0]      tag;
    logic                 cancel;
    sau_dispatch_status_e status;
    sau_dispatch_handle_t handle;
    logic                 drop_late;
    logic [HighW-1:0]     time_high;
    logic                 wrap;
    logic [KeyW-1:0]      key;
  } stage4_t;

  // ==========================================================================
  // Job slot pool state
  // ==========================================================================
  logic [  NumAcc-1:0][Jobs-1:0] live_q;
  logic [  NumAcc-1:0][Jobs-1:0] used_q;
  logic [  NumAcc-1:0][Jobs-1:0] upper_q;
  logic [    GenW-1:0]           gen_q     [NumAcc][Jobs];
  logic [    GenW-1:0]           gen_next  [NumAcc][Jobs];
  logic [    SrcW-1:0]           src_q     [NumAcc][Jobs];
  logic [    TagW-1:0]           tag_q     [NumAcc][Jobs];

  // ==========================================================================
  // Request channel
  // ==========================================================================
  logic                          ready_q;
  logic [InFlight-1:0]           taken_q;
  logic [   RoomW-1:0]           committed;
  logic                          taken;

  // Every transfer of the last four cycles holds a FIFO entry until its
  // response is written, whether or not it will be answered.
  always_comb begin
    committed = RoomW'(rsp_fifo_level_i);
    for (int unsigned k = 0; k < InFlight; k++) begin
      committed += RoomW'(taken_q[k]);
    end
  end

  assign req_ready_o = ready_q && (committed < RoomW'(Cfg.rsp_fifo_depth));
  assign taken       = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      taken_q <= '0;
    end else begin
      ready_q <= 1'b1;
      taken_q <= {taken_q[InFlight-2:0], taken};
    end
  end

  // ==========================================================================
  // Stage t + 1: opcode, accelerator and symbol checks, symbol product
  // ==========================================================================
  logic                                    valid1_q;
  req_t                                    req1_q;
  logic                                    valid1_d;

  sau_dispatch_abs_start_t                 abs1;
  logic                                    unused_abs1;
  sau_dispatch_sym_start_t                 sym1;
  logic                                    submit1;
  logic                                    cancel1;
  logic                                    symbol1;
  logic                                    acc_ok1;
  logic                                    enabled1;
  logic                                    sym_ok1;
  logic                    [SymStartW-1:0] sym_start1;
  logic                    [   CycleW-1:0] product1;
  stage2_t                                 stage2_d;

  assign valid1_d = taken && !src_reset_all[req_i.source];

  assign abs1 = sau_dispatch_abs_start_t'(req1_q.start);
  assign sym1 = sau_dispatch_sym_start_t'(req1_q.start);
  assign submit1 = req1_q.op == JOB_SUBMIT;
  assign cancel1 = req1_q.op == JOB_CANCEL;
  assign symbol1 = req1_q.form == FORM_SYMBOL;
  assign acc_ok1 = 32'(req1_q.acc) < NumAcc;
  assign enabled1 = acc_enable_all[req1_q.acc];

  // Both forms hold the frame in the same bits, read here from the symbol
  // layout
  assign unused_abs1 = ^{abs1.frame, abs1.unused};

  // A build with fewer table entries refuses the symbols it does not hold
  assign sym_ok1 = (sym1.hsf < hsf_count_i)
      && (SymCountW'(sym1.sym) < sym_count_i)
      && (32'(sym1.sym) < SymEntries);

  always_comb begin
    sym_start1 = '0;
    for (int unsigned s = 0; s < SymEntries; s++) begin
      if (sym1.sym == SymW'(s)) begin
        sym_start1 = sym_start_i[s];
      end
    end
  end

  // Five by eighteen bits, so the product always fits the cycle field. One
  // shifted copy of HSF_CYCLES for each bit of h is reduced in carry-save
  // form, and the prefix adder adds the two rows left.
  logic [KeyW:0] product_row    [HsfW];
  logic [KeyW:0] product_sum;
  logic [KeyW:0] product_carry;
  logic [KeyW:0] product_next;
  logic [KeyW:0] product_wide;
  logic          unused_product;

  always_comb begin
    for (int unsigned b = 0; b < HsfW; b++) begin
      product_row[b] = sym1.hsf[b] ? (KeyW + 1)'(hsf_cycles_i) << b : '0;
    end

    product_sum   = product_row[0];
    product_carry = '0;
    for (int unsigned b = 1; b < HsfW; b++) begin
      product_next = product_sum ^ product_carry ^ product_row[b];
      product_carry = ((product_sum & product_carry) | (product_sum & product_row[b])
          | (product_carry & product_row[b])) << 1;
      product_sum = product_next;
    end
  end

  assign product_wide   = prefix_sum(product_sum, product_carry, 1'b0);
  assign product1       = product_wide[CycleW-1:0];
  assign unused_product = ^product_wide[KeyW:CycleW];

  always_comb begin
    stage2_d.source    = req1_q.source;
    stage2_d.tag       = req1_q.tag;
    stage2_d.cancel    = cancel1;
    stage2_d.acc       = AccW'(req1_q.acc);
    stage2_d.drop_late = req1_q.drop_late;
    stage2_d.frame     = sym1.frame;
    stage2_d.word      = req1_q.word;

    if (!submit1 && !cancel1) begin
      stage2_d.status = ST_BAD_OP;
    end else if (cancel1) begin
      stage2_d.status = ST_OK;
    end else if (!acc_ok1) begin
      stage2_d.status = ST_RANGE;
    end else if (!enabled1) begin
      stage2_d.status = ST_DISABLED;
    end else if (symbol1 && !sym_ok1) begin
      stage2_d.status = ST_RANGE;
    end else begin
      stage2_d.status = ST_OK;
    end

    // The absolute form enters the same sum with the other terms zero
    if (symbol1) begin
      stage2_d.base   = product1;
      stage2_d.symbol = sym_start1;
      stage2_d.offset = sym1.offset;
    end else begin
      stage2_d.base   = abs1.cycle;
      stage2_d.symbol = '0;
      stage2_d.offset = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid1_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid1_d) begin
      req1_q <= req_i;
    end
  end

  // ==========================================================================
  // Stage t + 2: symbol sum
  // ==========================================================================
  logic                 valid2_q;
  stage2_t              stage2_q;
  logic                 valid2_d;

  logic    [CycleW-1:0] sum2;
  stage3_t              stage3_d;

  assign valid2_d = valid1_q && !src_reset_all[req1_q.source];

  // The sum needs no range check. A half-subframe below HSF_COUNT is at most
  // 30, so the largest sum is 8,191,968, below 2^23.
  assign sum2 = CycleW'(stage2_q.base) + CycleW'(stage2_q.symbol) + CycleW'(stage2_q.offset);

  // Lead against T(t + 2), which the time input carries in this cycle. The
  // key's terms and the complement of the time are reduced to two rows in
  // carry-save form and added by a prefix adder. The terms never carry out of
  // the cycle field, as above, so the rows sum to the key less the time.
  logic [KeyW:0] lead_term_key;
  logic [KeyW:0] lead_term_symbol;
  logic [KeyW:0] lead_term_offset;
  logic [KeyW:0] lead_term_time;
  logic [KeyW:0] lead_half_sum;
  logic [KeyW:0] lead_half_carry;
  logic [KeyW:0] lead_sum;
  logic [KeyW:0] lead_carry;
  logic [KeyW:0] lead2;

  assign lead_term_key = {1'b0, stage2_q.frame, stage2_q.base};
  assign lead_term_symbol = (KeyW + 1)'(stage2_q.symbol);
  assign lead_term_offset = (KeyW + 1)'(stage2_q.offset);
  assign lead_term_time = ~{1'b0, time_now_key_i};

  assign lead_half_sum = lead_term_key ^ lead_term_symbol ^ lead_term_offset;
  assign lead_half_carry = {
    (lead_term_key[KeyW-1:0] & lead_term_symbol[KeyW-1:0])
        | (lead_term_key[KeyW-1:0] & lead_term_offset[KeyW-1:0])
        | (lead_term_symbol[KeyW-1:0] & lead_term_offset[KeyW-1:0]),
    1'b0
  };

  assign lead_sum = lead_half_sum ^ lead_half_carry ^ lead_term_time;
  assign lead_carry = {
    (lead_half_sum[KeyW-1:0] & lead_half_carry[KeyW-1:0])
        | (lead_half_sum[KeyW-1:0] & lead_term_time[KeyW-1:0])
        | (lead_half_carry[KeyW-1:0] & lead_term_time[KeyW-1:0]),
    1'b0
  };

  assign lead2 = prefix_sum(lead_sum, lead_carry, 1'b1);

  always_comb begin
    stage3_d.source    = stage2_q.source;
    stage3_d.tag       = stage2_q.tag;
    stage3_d.cancel    = stage2_q.cancel;
    stage3_d.acc       = stage2_q.acc;
    stage3_d.drop_late = stage2_q.drop_late;
    stage3_d.key       = {stage2_q.frame, sum2};
    stage3_d.lead      = lead2;
    stage3_d.word      = stage2_q.word;
    stage3_d.status    = stage2_q.status;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid2_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_d) begin
      stage2_q <= stage2_d;
    end
  end

  // ==========================================================================
  // Stage t + 3: lead, allocation and handle checks
  // ==========================================================================
  logic    valid3_q;
  stage3_t stage3_q;
  logic    valid3_d;
  logic    checked3;
  logic    probed3;

  assign valid3_d = valid2_q && !src_reset_all[stage2_q.source];
  assign checked3 = valid3_q && !src_reset_all[stage3_q.source];
  assign probed3  = valid3_q && (stage3_q.status == ST_OK);

  // Lead against T(t + 2), formed in the stage before
  logic [  KeyW:0] lead_wide;
  logic [KeyW-1:0] lead;
  logic            lead_ok;

  assign lead_wide = stage3_q.lead;

  // The low time bits reach this stage one cycle early, as above
  logic unused_time_low;

  assign unused_time_low = ^time_q_i[KeyW-1:0];
  assign lead            = lead_wide[KeyW-1:0];
  assign lead_ok         = !lead[WindowBit] && (lead >= MinLead);

  // Handle of a cancel against the slots live at the start of t + 3
  sau_dispatch_handle_t            handle3;
  logic                            named_live;
  logic                 [GenW-1:0] named_gen;
  logic                 [SrcW-1:0] named_src;
  logic                            handle_ok;

  assign handle3 = sau_dispatch_handle_t'(stage3_q.word[HandleW-1:0]);

  always_comb begin
    named_live = 1'b0;
    named_gen  = '0;
    named_src  = '0;
    for (int unsigned a = 0; a < NumAcc; a++) begin
      for (int unsigned s = 0; s < Jobs; s++) begin
        if ((handle3.acc == AccW'(a)) && (handle3.slot == SlotW'(s))) begin
          named_live = live_q[a][s];
          named_gen  = gen_q[a][s];
          named_src  = src_q[a][s];
        end
      end
    end
  end

  assign handle_ok = named_live && (named_gen == handle3.gen) && (named_src == stage3_q.source);

  // First free slot at or after the pointer, cyclically. The pointer is
  // kept as the mask of the slots at or above it, and the free slots above
  // it sit below the others in one vector, so a single pick of the lowest
  // bit gives the round robin order.
  logic [  Jobs-1:0] pool_live;
  logic [  Jobs-1:0] pool_upper;
  logic [  GenW-1:0] pool_gen    [Jobs];
  logic [  Jobs-1:0] pool_free;
  logic [2*Jobs-1:0] order;
  logic [2*Jobs-1:0] first;
  logic [  Jobs-1:0] grant;
  logic [ SlotW-1:0] grant_slot;
  logic [  GenW-1:0] new_gen;
  logic [2*Jobs-1:0] grant_above;
  logic [  Jobs-1:0] next_upper;
  logic              candidate;
  logic              accept;

  // A slot keeps the generation of its last job, and its next job takes the
  // following one. A slot never used starts at zero. The next generation of
  // every slot is formed ahead of the pick.
  always_comb begin
    for (int unsigned a = 0; a < NumAcc; a++) begin
      for (int unsigned s = 0; s < Jobs; s++) begin
        gen_next[a][s] = gen_q[a][s] + GenW'(used_q[a][s]);
      end
    end
  end

  always_comb begin
    pool_live  = '0;
    pool_upper = '0;
    for (int unsigned s = 0; s < Jobs; s++) begin
      pool_gen[s] = '0;
    end
    for (int unsigned a = 0; a < NumAcc; a++) begin
      if (stage3_q.acc == AccW'(a)) begin
        pool_live  = live_q[a];
        pool_upper = upper_q[a];
        pool_gen   = gen_next[a];
      end
    end
  end

  always_comb begin
    pool_free  = ~pool_live;
    order      = {pool_free, pool_free & pool_upper};
    first      = order & ~any_below(order);
    grant      = first[Jobs-1:0] | first[2*Jobs-1:Jobs];
    grant_slot = slot_index(grant);

    new_gen    = '0;
    for (int unsigned s = 0; s < Jobs; s++) begin
      if (grant[s]) begin
        new_gen = new_gen | pool_gen[s];
      end
    end
  end

  // The pointer moves past the granted slot, and from the last slot back to
  // slot zero, where every slot is at or above it.
  assign grant_above = any_below({{Jobs{1'b0}}, grant});
  assign next_upper  = grant[Jobs-1] ? '1 : grant_above[Jobs-1:0];

  logic unused_grant_above;

  assign unused_grant_above = ^grant_above[2*Jobs-1:Jobs];

  assign candidate = probed3 && !stage3_q.cancel && (pool_free != '0);
  assign accept = checked3 && !stage3_q.cancel && (stage3_q.status == ST_OK) && lead_ok
      && (pool_free != '0);

  // Outcome
  logic    exec4_d;
  stage4_t stage4_d;

  assign exec4_d = accept || (checked3 && stage3_q.cancel && handle_ok);

  always_comb begin
    stage4_d.source    = stage3_q.source;
    stage4_d.tag       = stage3_q.tag;
    stage4_d.cancel    = stage3_q.cancel;
    stage4_d.drop_late = stage3_q.drop_late;

    if (stage3_q.status != ST_OK) begin
      stage4_d.status = stage3_q.status;
    end else if (stage3_q.cancel) begin
      stage4_d.status = handle_ok ? ST_OK : ST_BAD_HANDLE;
    end else if (!lead_ok) begin
      stage4_d.status = ST_LATE;
    end else if (pool_free == '0) begin
      stage4_d.status = ST_FULL;
    end else begin
      stage4_d.status = ST_OK;
    end

    if (stage3_q.cancel) begin
      stage4_d.handle = handle3;
    end else begin
      stage4_d.handle.acc  = stage3_q.acc;
      stage4_d.handle.slot = grant_slot;
      stage4_d.handle.gen  = new_gen;
    end

    stage4_d.time_high = time_q_i[TimeW-1:KeyW];
    stage4_d.wrap      = lead_wide[KeyW];
    stage4_d.key       = stage3_q.key;
  end

  // Probe and job word. Only a cancel's probe carries a slot. The word is
  // written for every submit that finds a free slot, accepted or not, to
  // keep the lead compare off the word store's enables. A slot that stays
  // free is never read.
  always_comb begin
    probe_o.valid  = probed3;
    probe_o.cancel = stage3_q.cancel;
    probe_o.acc    = stage3_q.cancel ? handle3.acc : stage3_q.acc;
    probe_o.key    = stage3_q.key;
    probe_o.slot   = handle3.slot;

    word_wr_o.valid = candidate;
    word_wr_o.acc   = stage3_q.acc;
    word_wr_o.slot  = grant_slot;
    word_wr_o.word  = stage3_q.word;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid3_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid3_d) begin
      stage3_q <= stage3_d;
    end
  end

  // ==========================================================================
  // Stage t + 4: execute and response write
  // ==========================================================================
  logic                 valid4_q;
  logic                 exec4_q;
  stage4_t              stage4_q;
  logic                 removed4;
  logic                 cancel_free;
  logic                 accepted4;
  logic    [ HighW-1:0] start_high4;
  logic    [NumAcc-1:0] submitted_q;

  assign removed4    = removed_all[stage4_q.handle.acc];
  assign cancel_free = exec4_q && stage4_q.cancel && removed4;
  assign accepted4   = exec4_q && !stage4_q.cancel;

  // The start time's high part steps up by one where the key lies below the
  // low bits of T(t + 2). The step is taken here because its carry comes
  // last out of the lead compare.
  assign start_high4 = stage4_q.time_high + HighW'(stage4_q.wrap);

  always_comb begin
    exec_o.valid     = exec4_q;
    exec_o.cancel    = stage4_q.cancel;
    exec_o.acc       = stage4_q.handle.acc;
    exec_o.key       = stage4_q.key;
    exec_o.slot      = stage4_q.handle.slot;
    exec_o.source    = stage4_q.source;
    exec_o.drop_late = stage4_q.drop_late;

    // A source in reset here still executes, but its response is not written
    rsp_wr_o.valid   = valid4_q && !src_reset_all[stage4_q.source];
    rsp_wr_o.source  = stage4_q.source;
    rsp_wr_o.tag     = stage4_q.tag;
    rsp_wr_o.handle  = (stage4_q.cancel || accepted4) ? stage4_q.handle : '0;
    rsp_wr_o.data    = accepted4 ? {start_high4, stage4_q.key} : '0;
    if (exec4_q && stage4_q.cancel) begin
      rsp_wr_o.status = removed4 ? ST_OK : ST_NOT_QUEUED;
    end else begin
      rsp_wr_o.status = stage4_q.status;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q    <= 1'b0;
      exec4_q     <= 1'b0;
      submitted_q <= '0;
    end else begin
      valid4_q <= checked3;
      exec4_q  <= exec4_d;
      for (int unsigned a = 0; a < NumAcc; a++) begin
        submitted_q[a] <= accepted4 && (stage4_q.handle.acc == AccW'(a));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (checked3) begin
      stage4_q <= stage4_d;
    end
  end

  assign submitted_o = submitted_q;

  // ==========================================================================
  // Job slot pool update
  // ==========================================================================
  logic [NumAcc-1:0][Jobs-1:0] alloc;
  logic [NumAcc-1:0][Jobs-1:0] slot_write;
  logic [NumAcc-1:0][Jobs-1:0] canceled;
  logic [NumAcc-1:0][Jobs-1:0] live_d;

  // Source and tag go with the job word, written for every submit that
  // finds a free slot
  always_comb begin
    for (int unsigned a = 0; a < NumAcc; a++) begin
      for (int unsigned s = 0; s < Jobs; s++) begin
        alloc[a][s] = accept && (stage3_q.acc == AccW'(a)) && grant[s];
        slot_write[a][s] = candidate && (stage3_q.acc == AccW'(a)) && grant[s];
        canceled[a][s]   = cancel_free && (stage4_q.handle.acc == AccW'(a))
            && (stage4_q.handle.slot == SlotW'(s));
      end
      live_d[a] = (live_q[a] & ~free_i[a] & ~canceled[a]) | alloc[a];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      used_q  <= '0;
      upper_q <= '1;
      for (int unsigned a = 0; a < NumAcc; a++) begin
        for (int unsigned s = 0; s < Jobs; s++) begin
          gen_q[a][s] <= '0;
        end
      end
    end else begin
      live_q <= live_d;
      for (int unsigned a = 0; a < NumAcc; a++) begin
        if (accept && (stage3_q.acc == AccW'(a))) begin
          upper_q[a] <= next_upper;
        end
        for (int unsigned s = 0; s < Jobs; s++) begin
          if (alloc[a][s]) begin
            used_q[a][s] <= 1'b1;
            gen_q[a][s]  <= gen_next[a][s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < NumAcc; a++) begin
      for (int unsigned s = 0; s < Jobs; s++) begin
        if (slot_write[a][s]) begin
          src_q[a][s] <= stage3_q.source;
          tag_q[a][s] <= stage3_q.tag;
        end
      end
    end
  end

  // The count is taken from the live bits, which are registers, so the late
  // frees and the allocation stay off its path
  always_comb begin
    for (int unsigned a = 0; a < NumAcc; a++) begin
      live_count_o[a] = count_ones(live_q[a]);
    end
  end

  assign slot_gen_o = gen_q;
  assign slot_src_o = src_q;
  assign slot_tag_o = tag_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Transfers still to be answered, shifted along beside the stages
  logic [InFlight-1:0] expect_q;
  logic [    SrcW-1:0] expect_source_q[InFlight];
  logic [    TagW-1:0] expect_tag_q   [InFlight];
  logic                expect_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q[0] <= taken && !src_reset_all[req_i.source];
      for (int unsigned k = 1; k < InFlight; k++) begin
        expect_q[k] <= expect_q[k-1] && !src_reset_all[expect_source_q[k-1]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    expect_source_q[0] <= req_i.source;
    expect_tag_q[0]    <= req_i.tag;
    for (int unsigned k = 1; k < InFlight; k++) begin
      expect_source_q[k] <= expect_source_q[k-1];
      expect_tag_q[k]    <= expect_tag_q[k-1];
    end
  end

  assign expect_rsp = expect_q[InFlight-1] && !src_reset_all[expect_source_q[InFlight-1]];

  // An execute follows the probe of the same request
  sau_dispatch_probe_t probe_past_q;
  logic                bad_exec;

  always_ff @(posedge clk_i) begin
    probe_past_q <= probe_o;
  end

  assign bad_exec = exec_o.valid
      && !(probe_past_q.valid
        && (probe_past_q.cancel == exec_o.cancel)
        && (probe_past_q.acc == exec_o.acc)
        && (exec_o.cancel ? (probe_past_q.slot == exec_o.slot) : (probe_past_q.key == exec_o.key)));

  // Live slots counted from allocations and frees
  logic [LevelW-1:0] shadow_count_q[NumAcc];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned a = 0; a < NumAcc; a++) begin
        shadow_count_q[a] <= '0;
      end
    end else begin
      for (int unsigned a = 0; a < NumAcc; a++) begin
        shadow_count_q[a] <= shadow_count_q[a] + LevelW'($countones(alloc[a])) -
            LevelW'($countones(free_i[a] | canceled[a]));
      end
    end
  end

  // Pool invariants, one bit per accelerator
  logic [NumAcc-1:0] bad_alloc;
  logic [NumAcc-1:0] bad_free;
  logic [NumAcc-1:0] bad_count;
  logic [NumAcc-1:0] bad_upper;
  logic [NumAcc-1:0] bad_removed;

  always_comb begin
    for (int unsigned a = 0; a < NumAcc; a++) begin
      bad_alloc[a] = (alloc[a] & live_q[a]) != '0;
      bad_free[a] = (((free_i[a] | canceled[a]) & ~live_q[a]) != '0)
          || ((free_i[a] & canceled[a]) != '0);
      bad_count[a] = (live_count_o[a] != shadow_count_q[a]) ||
          (32'(live_count_o[a]) != $countones(live_q[a]));
      bad_upper[a] = (upper_q[a] == '0) || ((upper_q[a] << 1) & ~upper_q[a]) != '0;
      bad_removed[a] = exec_removed_i[a]
          && !(exec_o.valid && exec_o.cancel && (exec_o.acc == AccW'(a)));
    end
  end

  assert property (@(posedge clk_i) (!rst_ni || !$past(rst_ni)) |-> !req_ready_o)
  else $error("request channel ready in reset or in its first cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_wr_o.valid == expect_rsp)
  else $error("response write not exactly four cycles after its transfer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_wr_o.valid |-> (rsp_wr_o.source == expect_source_q[InFlight-1])
        && (rsp_wr_o.tag == expect_tag_q[InFlight-1]))
  else $error("response written for another transfer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) exec_o.valid |-> 32'(exec_o.acc) < NumAcc)
  else $error("execute for an accelerator out of range: %0d", $sampled(exec_o.acc));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_exec)
  else $error("execute without the probe of the same request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(alloc))
  else $error("more than one slot allocated in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_alloc == '0)
  else $error("live slot allocated: %b", $sampled(bad_alloc));

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_free == '0)
  else $error("free of a slot that is not live, or freed twice: %b", $sampled(bad_free));

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_count == '0)
  else $error("live count differs from the live bits: %b", $sampled(bad_count));

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_upper == '0)
  else $error("allocation pointer mask not a run up to the last slot: %b", $sampled(bad_upper));

  assert property (@(posedge clk_i) disable iff (!rst_ni) bad_removed == '0)
  else $error("removal reported without a cancel executing: %b", $sampled(bad_removed));

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(submitted_o))
  else $error("submits counted on two accelerators in one cycle");
`endif

endmodule
