// ============================================================================
// sau_l2_data.sv
// L2 bank data path: macros, forwarding, merge, atomics
// ============================================================================
module sau_l2_data
  import sau_l2_pkg::*;
#(
  parameter sau_l2_cfg_t Cfg  = L2FullCfg,
  parameter int unsigned Bank = 0
) (
  input logic clk_i,
  // Assertions sample the reset as their disable condition.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Request from the decision
  input sau_l2_dreq_t dreq_i,

  // Gathered fill line
  output logic [TrackerW-1:0] fill_tracker_o,
  input  logic [   LineW-1:0] fill_data_i,

  // Data-out stage results
  output sau_l2_bout_t bout_o,
  output sau_l2_done_t done_o,
  output sau_l2_wb_t   wb_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned Pairs     = 2;
  localparam int unsigned Halves    = LineW / RowW;
  localparam int unsigned WordW     = sau_pkg::DataW;
  localparam int unsigned HalfWordW = WordW / 2;
  localparam int unsigned ByteW     = 8;
  localparam int unsigned WayBits   = (Cfg.ways > 1) ? $clog2(Cfg.ways) : 0;
  localparam int unsigned Rows      = (Cfg.sets_per_bank / Pairs) * Cfg.ways;
  localparam int unsigned RowAddrW  = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned BankBits  = l2_bank_bits(Cfg.num_banks);

  if ((Cfg.sets_per_bank < Pairs) || (Cfg.sets_per_bank > 64) ||
      ((Cfg.sets_per_bank & (Cfg.sets_per_bank - 1)) != 0)) begin : g_bad_sets
    $error("sau_l2_data: sets_per_bank must be a power of two from 2 to 64");
  end

  if ((Cfg.ways > 8) || ((Cfg.ways & (Cfg.ways - 1)) != 0)) begin : g_bad_ways
    $error("sau_l2_data: ways must be a power of two up to 8");
  end

  if (Cfg.trackers > (1 << TrackerW)) begin : g_bad_trackers
    $error("sau_l2_data: trackers exceed the tracker field");
  end

  // ==========================================================================
  // Line locations
  // ==========================================================================
  typedef struct packed {
    logic                pair;
    logic [RowAddrW-1:0] row;
  } location_t;

  // The low set bit picks the macro pair, and the row is the rest of the set
  // above the way.
  function automatic location_t locate(logic [5:0] set, logic [2:0] way);
    location_t   location;
    int unsigned row;

    row           = (int'(set) >> 1) << WayBits;
    row           = row | int'(way);
    location.pair = set[0];
    location.row  = RowAddrW'(row);
    return location;
  endfunction

  function automatic sau_l2_kind_e response_kind(sau_l2_op_e op);
    if (l2_is_atomic(op)) begin
      return L2_RSP_ATOMIC;
    end else if ((op == L2_READ) || (op == L2_READ_LINE)) begin
      return L2_RSP_DATA;
    end else begin
      return L2_RSP_ACK;
    end
  endfunction

  function automatic logic [ChunkW-1:0] byte_bits(logic [MaskW-1:0] mask);
    logic [ChunkW-1:0] bits;

    for (int unsigned index = 0; index < MaskW; index++) begin
      bits[index*ByteW+:ByteW] = {ByteW{mask[index]}};
    end
    return bits;
  endfunction

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  // Data-out stage
  logic                                     s5_respond_q;
  logic                                     s5_needs_line_q;
  logic                                     s5_write_q;
  logic                                     s5_victim_q;
  logic                                     s5_perform_q;
  logic                                     s5_fill_q;
  logic                                     s5_atomic_q;
  logic                                     s5_read_op_q;
  logic                                     s5_is_line_q;
  logic                                     s5_from_macro_q;
  logic                                     s5_fwd_write_q;
  logic                                     s5_fwd_written_q;
  logic                                     s5_fwd_older_q;
  location_t                                s5_location_q;
  sau_l2_kind_e                             s5_kind_q;
  sau_l2_status_e                           s5_status_q;
  logic                   [      PortW-1:0] s5_port_q;
  logic                   [     L2TagW-1:0] s5_tag_q;
  logic                                     s5_store_q;
  logic                                     s5_drain_epoch_q;
  logic                   [ResetEpochW-1:0] s5_reset_epoch_q;
  logic                   [   TrackerW-1:0] s5_tracker_q;
  logic                   [  LineAddrW-1:0] s5_victim_line_q;
  logic                   [            1:0] s5_chunk_q;
  logic                   [            2:0] s5_word_q;
  logic                                     s5_size64_q;
  logic                                     s5_upper_q;
  sau_pkg::sau_alu_ctrl_t                   s5_ctrl_q;
  logic                   [      MaskW-1:0] s5_mask_q;
  logic                   [     ChunkW-1:0] s5_data_q;

  // Data-write stage
  logic                                     write_valid_q;
  location_t                                write_location_q;
  logic                   [      LineW-1:0] write_line_q;

  // Line written in the cycle before, and the one before that
  logic                                     written_valid_q;
  location_t                                written_location_q;
  logic                   [      LineW-1:0] written_line_q;
  logic                                     older_valid_q;
  logic                   [      LineW-1:0] older_line_q;

  // ==========================================================================
  // Stage 4: data read
  // ==========================================================================
  location_t                                s4_location;
  logic                                     s4_needs_line;
  logic                                     s4_write;
  logic                                     s4_atomic;
  logic                                     s4_upper;
  logic                                     s4_match_write;
  logic                                     s4_match_written;
  logic                                     s4_match_older;
  logic                                     s4_forward;
  logic                                     s4_read;
  logic                   [      WordW-1:0] s4_operand;
  logic                   [      WordW-1:0] s4_compare;

  assign s4_location   = locate(dreq_i.set, dreq_i.way);
  assign s4_needs_line = dreq_i.valid && (dreq_i.perform || dreq_i.victim);
  assign s4_write      = dreq_i.valid && (dreq_i.fill || (dreq_i.perform && dreq_i.store));
  assign s4_atomic     = l2_is_atomic(dreq_i.op);
  assign s4_upper      = dreq_i.offset[0] && !dreq_i.size64;

  // Row forwarding
  // Each source is matched by the stage it will have reached when this
  // request is in the data-out stage: the writer now in data-out will be in
  // the data-write register, the writer now in data-write in the written
  // register, and the row written last cycle in the older register. A request
  // with any match skips the macro read.
  assign s4_match_write   = s5_write_q && (s5_location_q == s4_location);
  assign s4_match_written = write_valid_q && (write_location_q == s4_location);
  assign s4_match_older   = written_valid_q && (written_location_q == s4_location);
  assign s4_forward       = s4_match_write || s4_match_written || s4_match_older;
  assign s4_read          = s4_needs_line && !s4_forward;

  // Atomic operands
  assign s4_operand = sau_pkg::sau_alu_place(
      dreq_i.data[OperandLsb+:WordW], dreq_i.size64, s4_upper
  );
  assign s4_compare = sau_pkg::sau_alu_place(
      dreq_i.data[CompareLsb+:WordW], dreq_i.size64, s4_upper
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_respond_q    <= 1'b0;
      s5_needs_line_q <= 1'b0;
      s5_write_q      <= 1'b0;
      s5_victim_q     <= 1'b0;
    end else begin
      s5_respond_q    <= dreq_i.valid && dreq_i.respond;
      s5_needs_line_q <= s4_needs_line;
      s5_write_q      <= s4_write;
      s5_victim_q     <= dreq_i.valid && dreq_i.victim;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dreq_i.valid) begin
      s5_perform_q     <= dreq_i.perform;
      s5_fill_q        <= dreq_i.fill;
      s5_atomic_q      <= s4_atomic;
      s5_read_op_q     <= dreq_i.op == L2_READ;
      s5_is_line_q     <= dreq_i.read_line;
      s5_from_macro_q  <= !s4_forward;
      s5_fwd_write_q   <= s4_match_write;
      s5_fwd_written_q <= s4_match_written && !s4_match_write;
      s5_fwd_older_q   <= s4_match_older && !s4_match_written && !s4_match_write;
      s5_location_q    <= s4_location;
      s5_kind_q        <= response_kind(dreq_i.op);
      s5_status_q      <= dreq_i.status;
      s5_port_q        <= dreq_i.port;
      s5_tag_q         <= dreq_i.tag;
      s5_store_q       <= dreq_i.store;
      s5_drain_epoch_q <= dreq_i.drain_epoch;
      s5_reset_epoch_q <= dreq_i.reset_epoch;
      s5_tracker_q     <= dreq_i.tracker;
      s5_victim_line_q <= dreq_i.victim_line;
      s5_chunk_q       <= dreq_i.offset[3:2];
      s5_word_q        <= dreq_i.offset[3:1];
      s5_size64_q      <= dreq_i.size64;
      s5_upper_q       <= s4_upper;
      s5_ctrl_q        <= sau_pkg::sau_alu_ctrl(dreq_i.op, dreq_i.size64, s4_upper);
      s5_mask_q        <= dreq_i.mask;
      s5_data_q        <= s4_atomic ? {s4_compare, s4_operand} : dreq_i.data;
    end
  end

  // ==========================================================================
  // Data macros
  // ==========================================================================
  logic [Pairs-1:0] pair_read;
  logic [Pairs-1:0] pair_write;
  logic [LineW-1:0] pair_line  [Pairs];

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    logic [RowAddrW-1:0] address;

    assign pair_read[pair]  = s4_read && (s4_location.pair == 1'(pair));
    assign pair_write[pair] = write_valid_q && (write_location_q.pair == 1'(pair));
    assign address          = pair_write[pair] ? write_location_q.row : s4_location.row;

    for (genvar half = 0; half < Halves; half++) begin : g_half
      sau_ram_1rw #(
        .Depth(Rows),
        .Width(RowW)
      ) u_ram (
        .clk_i    (clk_i),
        .en_i     (pair_read[pair] || pair_write[pair]),
        .we_i     (pair_write[pair]),
        .addr_i   (address),
        .wr_data_i(write_line_q[half*RowW+:RowW]),
        .rd_data_o(pair_line[pair][half*RowW+:RowW])
      );
    end
  end

  // ==========================================================================
  // Stage 5: data out
  // ==========================================================================
  logic [ LineW-1:0] old_line;
  logic [ChunkW-1:0] old_chunk;
  logic [ WordW-1:0] old_word;
  logic [ WordW-1:0] new_word;
  logic [ LineW-1:0] new_line;
  logic [ChunkW-1:0] write_bits;
  logic [ WordW-1:0] old_value;
  logic [ LineW-1:0] response_data;

  // Old line
  // The macro output is the first choice of the mux, so it passes one level
  // on its way to the ALU. Each 64-bit word has its own copy of the selects,
  // which would otherwise drive the whole line through a buffer tree.
  for (genvar word = 0; word < LineW / WordW; word++) begin : g_old_word
    (* keep *) logic from_macro_q;
    (* keep *) logic fwd_write_q;
    (* keep *) logic fwd_written_q;

    always_ff @(posedge clk_i) begin
      if (dreq_i.valid) begin
        from_macro_q  <= !s4_forward;
        fwd_write_q   <= s4_match_write;
        fwd_written_q <= s4_match_written && !s4_match_write;
      end
    end

    always_comb begin
      if (from_macro_q) begin
        old_line[word*WordW+:WordW] = pair_line[s5_location_q.pair][word*WordW+:WordW];
      end else if (fwd_write_q) begin
        old_line[word*WordW+:WordW] = write_line_q[word*WordW+:WordW];
      end else if (fwd_written_q) begin
        old_line[word*WordW+:WordW] = written_line_q[word*WordW+:WordW];
      end else begin
        old_line[word*WordW+:WordW] = older_line_q[word*WordW+:WordW];
      end
    end
  end

  assign old_chunk = old_line[s5_chunk_q*ChunkW+:ChunkW];
  assign old_word  = old_line[s5_word_q*WordW+:WordW];

  // Atomic
  sau_atomic_alu u_alu (
    .ctrl_i   (s5_ctrl_q),
    .old_i    (old_word),
    .operand_i(s5_data_q[WordW-1:0]),
    .compare_i(s5_data_q[ChunkW-1:WordW]),
    .word_o   (new_word)
  );

  // New line
  assign write_bits = byte_bits(s5_mask_q);

  always_comb begin
    new_line = old_line;
    if (s5_fill_q) begin
      new_line = fill_data_i;
    end else if (s5_atomic_q) begin
      new_line[s5_word_q*WordW+:WordW] = new_word;
    end else begin
      new_line[s5_chunk_q*ChunkW+:ChunkW] = (s5_data_q & write_bits) | (old_chunk & ~write_bits);
    end
  end

  // Response data
  always_comb begin
    if (s5_size64_q) begin
      old_value = old_word;
    end else if (s5_upper_q) begin
      old_value = {{HalfWordW{1'b0}}, old_word[WordW-1:HalfWordW]};
    end else begin
      old_value = {{HalfWordW{1'b0}}, old_word[HalfWordW-1:0]};
    end
  end

  always_comb begin
    response_data = '0;
    if (s5_perform_q) begin
      if (s5_is_line_q) begin
        response_data = old_line;
      end else if (s5_read_op_q) begin
        response_data[ChunkW-1:0] = old_chunk & write_bits;
      end else if (s5_atomic_q) begin
        response_data[WordW-1:0] = old_value;
      end
    end
  end

  // Outputs
  always_comb begin
    bout_o             = '0;
    bout_o.valid       = s5_respond_q;
    bout_o.port        = s5_port_q;
    bout_o.reset_epoch = s5_reset_epoch_q;
    bout_o.is_line     = s5_is_line_q;
    bout_o.kind        = s5_kind_q;
    bout_o.tag         = s5_tag_q;
    bout_o.status      = s5_status_q;
    bout_o.data        = response_data;
  end

  always_comb begin
    done_o             = '0;
    done_o.valid       = s5_respond_q;
    done_o.port        = s5_port_q;
    done_o.store       = s5_store_q;
    done_o.drain_epoch = s5_drain_epoch_q;
    done_o.reset_epoch = s5_reset_epoch_q;
  end

  always_comb begin
    wb_o         = '0;
    wb_o.valid   = s5_victim_q;
    wb_o.tracker = s5_tracker_q;
    wb_o.line    = s5_victim_line_q;
    wb_o.data    = old_line;
  end

  assign fill_tracker_o = s5_tracker_q;

  // ==========================================================================
  // Stage 6: data write
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q   <= 1'b0;
      written_valid_q <= 1'b0;
      older_valid_q   <= 1'b0;
    end else begin
      write_valid_q   <= s5_write_q;
      written_valid_q <= write_valid_q;
      older_valid_q   <= written_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_write_q) begin
      write_location_q <= s5_location_q;
      write_line_q     <= new_line;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_q) begin
      written_location_q <= write_location_q;
      written_line_q     <= write_line_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (written_valid_q) begin
      older_line_q <= written_line_q;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Request from the decision
  a_dreq_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(dreq_i.valid))
  else $error("bank %0d: data request valid unknown", Bank);

  a_dreq_fields_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dreq_i.valid |-> !$isunknown(
      {
        dreq_i.op,
        dreq_i.respond,
        dreq_i.status,
        dreq_i.perform,
        dreq_i.read_line,
        dreq_i.fill,
        dreq_i.victim,
        dreq_i.set,
        dreq_i.way,
        dreq_i.port,
        dreq_i.store
      }
  ))
  else $error("bank %0d: data request fields unknown", Bank);

  a_dreq_location :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dreq_i.valid |-> (32'(dreq_i.set) < Cfg.sets_per_bank) && (32'(dreq_i.way) < Cfg.ways))
  else $error("bank %0d: set %0d way %0d out of range", Bank, dreq_i.set, dreq_i.way);

  a_dreq_perform_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dreq_i.valid && dreq_i.perform |-> dreq_i.respond && (dreq_i.status == L2_ST_OK))
  else $error("bank %0d: performed request without a good response", Bank);

  a_dreq_error_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dreq_i.valid && dreq_i.respond && !dreq_i.perform |-> (dreq_i.status != L2_ST_OK))
  else $error("bank %0d: good response without the operation", Bank);

  a_dreq_fill_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dreq_i.valid && dreq_i.fill |-> !dreq_i.respond && !dreq_i.perform && !dreq_i.victim)
  else $error("bank %0d: fill combined with a request", Bank);

  a_dreq_victim_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dreq_i.valid && dreq_i.victim |-> !dreq_i.respond && !dreq_i.perform)
  else $error("bank %0d: victim read combined with a response", Bank);

  a_dreq_tracker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dreq_i.valid && (dreq_i.fill || dreq_i.victim) |->
      !$isunknown(
      dreq_i.tracker
  ) && (32'(dreq_i.tracker) < Cfg.trackers))
  else $error("bank %0d: tracker %0d out of range", Bank, dreq_i.tracker);

  a_dreq_atomic_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dreq_i.valid && dreq_i.perform && s4_atomic && dreq_i.size64 |-> !dreq_i.offset[0])
  else $error("bank %0d: 64-bit atomic on an odd word half", Bank);

  if (BankBits > 0) begin : g_victim_bank
    a_victim_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dreq_i.valid && dreq_i.victim |->
        (32'(dreq_i.victim_line[BankLsb-LineOffW+:BankBits]) == Bank))
    else $error("bank %0d: victim line %0h of another bank", Bank, dreq_i.victim_line);
  end

  // Macro port
  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair_check
    a_read_write_one_pair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(pair_read[pair] && pair_write[pair]))
    else $error("bank %0d: pair %0d read and written in one cycle", Bank, pair);

    a_macro_read_before :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      s5_needs_line_q && s5_from_macro_q && (s5_location_q.pair == 1'(pair)) |->
        $past(
        pair_read[pair]
    ))
    else $error("bank %0d: line of pair %0d used without a read", Bank, pair);
  end

  a_macro_enables_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({pair_read, pair_write}))
  else $error("bank %0d: macro enable unknown", Bank);

  // Forwarding
  a_source_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s5_needs_line_q |-> $onehot(
      {s5_from_macro_q, s5_fwd_write_q, s5_fwd_written_q, s5_fwd_older_q}
  ))
  else $error("bank %0d: line sources not one-hot", Bank);

  a_source_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s5_needs_line_q && s5_fwd_write_q |-> write_valid_q && (write_location_q == s5_location_q))
  else $error("bank %0d: forward from an empty or foreign data-write register", Bank);

  a_source_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s5_needs_line_q && s5_fwd_written_q |->
      written_valid_q && (written_location_q == s5_location_q))
  else $error("bank %0d: forward from an empty or foreign written register", Bank);

  a_source_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s5_needs_line_q && s5_fwd_older_q |-> older_valid_q)
  else $error("bank %0d: forward from an empty older register", Bank);

  // A line taken from the macro must be the newest copy of its row
  a_macro_not_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s5_needs_line_q && s5_from_macro_q |->
      !(write_valid_q && (write_location_q == s5_location_q)) &&
      !(written_valid_q && (written_location_q == s5_location_q)))
  else $error("bank %0d: stale macro line at row %0d", Bank, s5_location_q.row);


  // Results
  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {bout_o.valid, done_o.valid, wb_o.valid, write_valid_q}
  ))
  else $error("bank %0d: output valid unknown", Bank);

  a_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bout_o.valid |-> !$isunknown(
      {bout_o.port, bout_o.reset_epoch, bout_o.is_line, bout_o.kind, bout_o.tag, bout_o.status}
  ))
  else $error("bank %0d: response fields unknown", Bank);

  a_response_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bout_o.valid == done_o.valid)
  else $error("bank %0d: response without its end", Bank);

  a_fill_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s5_write_q && s5_fill_q |-> !$isunknown(
      fill_data_i
  ))
  else $error("bank %0d: fill data of tracker %0d unknown", Bank, s5_tracker_q);

  // Every line written was filled before, so an unknown bit is a read of a
  // row that was never written or of a macro output after a write
  a_write_line_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_q |-> !$isunknown(
      {write_location_q, write_line_q}
  ))
  else $error("bank %0d: unknown line written to row %0d", Bank, write_location_q.row);

  a_victim_line_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_o.valid |-> !$isunknown(
      {wb_o.tracker, wb_o.line, wb_o.data}
  ))
  else $error("bank %0d: victim line unknown", Bank);
`endif

endmodule
