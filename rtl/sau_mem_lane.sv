// ============================================================================
// sau_mem_lane.sv
// Read-modify-write pipeline of one memory lane
// ============================================================================
module sau_mem_lane
  import sau_pkg::*;
#(
  parameter sau_cfg_t Cfg = SauClusterCfg
) (
  input  logic                           clk_i,
  // The assertions' disable iff reads the reset, which Verilator counts as a
  // synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  input  logic                           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  sau_lane_op_t                   op_i,
  input  logic         [Cfg.num_req-1:0] in_reset_i,
  output sau_result_t                    res_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================
  localparam int unsigned Rows     = Cfg.words_per_bank / Cfg.lanes_per_bank;
  localparam int unsigned RowAddrW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned HalfW    = DataW / 2;
  localparam int unsigned IdSpace  = 2 ** ReqIdW;

  // ==========================================================================
  // Requester kills
  // ==========================================================================
  logic [IdSpace-1:0] in_reset_all;

  always_comb begin
    in_reset_all                  = '0;
    in_reset_all[Cfg.num_req-1:0] = in_reset_i;
  end

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  // Stage 1, the operation as accepted
  logic                         s1_valid_q;
  logic          [  ReqIdW-1:0] s1_req_id_q;
  sau_op_e                      s1_op_q;
  logic                         s1_size64_q;
  logic                         s1_upper_q;
  logic          [RowAddrW-1:0] s1_row_q;
  logic          [   DataW-1:0] s1_data_q;
  logic          [   DataW-1:0] s1_cmp_q;

  // Stage 2, operand select
  logic                         s2_valid_q;
  logic          [  ReqIdW-1:0] s2_req_id_q;
  logic          [RowAddrW-1:0] s2_row_q;
  sau_alu_ctrl_t                s2_ctrl_q;
  logic          [   DataW-1:0] s2_operand_q;
  logic          [   DataW-1:0] s2_compare_q;
  logic                         s2_match_exec_q;
  logic                         s2_match_wb_q;
  logic                         s2_match_written_q;

  // Stage 3, execute
  logic                         s3_valid_q;
  logic          [  ReqIdW-1:0] s3_req_id_q;
  logic          [RowAddrW-1:0] s3_row_q;
  sau_alu_ctrl_t                s3_ctrl_q;
  logic          [   DataW-1:0] s3_operand_q;
  logic          [   DataW-1:0] s3_compare_q;
  logic          [   DataW-1:0] s3_old_q;

  // Write-back register, holding the word executed in the previous cycle,
  // which is written into the RAM in this cycle
  logic                         wb_valid_q;
  logic          [RowAddrW-1:0] wb_row_q;
  logic          [   DataW-1:0] wb_word_q;

  // Word written into the RAM at the previous edge
  logic                         written_valid_q;
  logic          [RowAddrW-1:0] written_row_q;
  logic          [   DataW-1:0] written_word_q;

  logic                         s1_live;
  logic                         s2_live;
  logic                         s3_live;

  assign s1_live = s1_valid_q && !in_reset_all[s1_req_id_q];
  assign s2_live = s2_valid_q && !in_reset_all[s2_req_id_q];
  assign s3_live = s3_valid_q && !in_reset_all[s3_req_id_q];

  // ==========================================================================
  // Stage 1 (a+1): read address, decode, forward match
  // ==========================================================================
  sau_alu_ctrl_t             s1_ctrl;
  logic          [DataW-1:0] s1_operand;
  logic          [DataW-1:0] s1_compare;
  logic                      s1_match_exec;
  logic                      s1_match_wb;
  logic                      s1_match_written;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= op_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_i.valid) begin
      s1_req_id_q <= op_i.req_id;
      s1_op_q     <= op_i.op;
      s1_size64_q <= op_i.size64;
      s1_upper_q  <= op_i.upper;
      s1_row_q    <= op_i.row[RowAddrW-1:0];
      s1_data_q   <= op_i.data;
      s1_cmp_q    <= op_i.cmp;
    end
  end

  // Row bits above the lane depth are zero by the ingress range check
  if (RowAddrW < RowW) begin : g_row_unused
    logic unused_row_high;
    assign unused_row_high = ^op_i.row[RowW-1:RowAddrW];
  end

  // Operation decode
  assign s1_ctrl = sau_alu_ctrl(s1_op_q, s1_size64_q, s1_upper_q);

  // Operand alignment
  // Placed here rather than in the ALU, so the execute loop sees registered
  // operands.
  assign s1_operand = sau_alu_place(s1_data_q, s1_size64_q, s1_upper_q);
  assign s1_compare = sau_alu_place(s1_cmp_q, s1_size64_q, s1_upper_q);

  // Forward match
  // Matched here from registered rows, so stage 2 only has to qualify the
  // execute match with the kill of that cycle.
  assign s1_match_exec    = s2_live && (s2_row_q == s1_row_q);
  assign s1_match_wb      = s3_live && (s3_row_q == s1_row_q);
  assign s1_match_written = wb_valid_q && (wb_row_q == s1_row_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_req_id_q        <= s1_req_id_q;
      s2_row_q           <= s1_row_q;
      s2_ctrl_q          <= s1_ctrl;
      s2_operand_q       <= s1_operand;
      s2_compare_q       <= s1_compare;
      s2_match_exec_q    <= s1_match_exec;
      s2_match_wb_q      <= s1_match_wb;
      s2_match_written_q <= s1_match_written;
    end
  end

  // ==========================================================================
  // Memory
  // ==========================================================================
  // The RAM is written from the write-back register in the cycle after the
  // execute cycle, so the macro data pins load a register rather than the
  // end of the ALU. The word counts as written in its execute cycle, and a
  // third forward source covers the read that meets the late write.
  logic [DataW-1:0] ram_rd_data;
  logic [DataW-1:0] new_word;

  sau_ram_1r1w #(
    .Depth(Rows),
    .Width(DataW)
  ) u_ram (
    .clk_i    (clk_i),
    .rd_en_i  (s1_valid_q),
    .rd_addr_i(s1_row_q),
    .rd_data_o(ram_rd_data),
    .wr_en_i  (wb_valid_q),
    .wr_addr_i(wb_row_q),
    .wr_data_i(wb_word_q)
  );

  // ==========================================================================
  // Stage 2 (a+2): operand select
  // ==========================================================================
  logic             sel_exec;
  logic             sel_wb;
  logic             sel_written;
  logic             sel_ram;
  logic [DataW-1:0] s2_old;

  // An operation killed in its execute cycle writes nothing, so it is never
  // forwarded and the older sources take over.
  assign sel_exec    = s2_match_exec_q && s3_live;
  assign sel_wb      = s2_match_wb_q && !sel_exec;
  assign sel_written = s2_match_written_q && !sel_exec && !s2_match_wb_q;
  assign sel_ram     = !sel_exec && !s2_match_wb_q && !s2_match_written_q;

  always_comb begin
    if (sel_exec) begin
      s2_old = new_word;
    end else if (sel_wb) begin
      s2_old = wb_word_q;
    end else if (sel_written) begin
      s2_old = written_word_q;
    end else begin
      s2_old = ram_rd_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_req_id_q  <= s2_req_id_q;
      s3_row_q     <= s2_row_q;
      s3_ctrl_q    <= s2_ctrl_q;
      s3_operand_q <= s2_operand_q;
      s3_compare_q <= s2_compare_q;
      s3_old_q     <= s2_old;
    end
  end

  // ==========================================================================
  // Stage 3 (a+3): execute, load the write-back register
  // ==========================================================================
  sau_atomic_alu u_alu (
    .ctrl_i   (s3_ctrl_q),
    .old_i    (s3_old_q),
    .operand_i(s3_operand_q),
    .compare_i(s3_compare_q),
    .word_o   (new_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= s3_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_live) begin
      wb_row_q  <= s3_row_q;
      wb_word_q <= new_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= 1'b0;
    end else begin
      written_valid_q <= wb_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_valid_q) begin
      written_row_q  <= wb_row_q;
      written_word_q <= wb_word_q;
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  logic [DataW-1:0] res_data;

  // Old value as returned
  // Aligned from s3_old_q, which already holds the old word, rather than
  // kept in a register of its own loaded off the forwarding mux. Only the
  // stage 3 registers feed it. Valid drops in the cycle the requester enters
  // reset, which is the same kill that suppresses the write.
  always_comb begin
    if (s3_ctrl_q.size64) begin
      res_data = s3_old_q;
    end else if (s3_ctrl_q.upper) begin
      res_data = {{HalfW{1'b0}}, s3_old_q[DataW-1:HalfW]};
    end else begin
      res_data = {{HalfW{1'b0}}, s3_old_q[HalfW-1:0]};
    end
  end

  always_comb begin
    res_o            = '0;
    res_o.valid      = s3_live;
    res_o.req_id     = s3_req_id_q;
    res_o.rsp.status = ST_OK;
    res_o.rsp.data   = res_data;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Accepted operation
  a_op_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(op_i.valid))
  else $error("operation valid unknown");

  a_op_fields_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_i.valid |-> !$isunknown({op_i.req_id, op_i.op, op_i.size64, op_i.upper, op_i.row}))
  else $error("operation fields unknown");

  a_op_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_i.valid |-> is_mem_op(op_i.op))
  else $error("operation %0h is not a memory operation", op_i.op);

  if (Cfg.num_req < IdSpace) begin : g_requester_range
    a_op_requester :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_i.valid |-> (op_i.req_id < ReqIdW'(Cfg.num_req)))
    else $error("requester %0d out of range", op_i.req_id);
  end

  if (Rows < 2 ** RowW) begin : g_row_range
    a_op_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_i.valid |-> (op_i.row < RowW'(Rows)))
    else $error("row %0d out of range", op_i.row);
  end

  a_op_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_i.valid && op_i.size64 |-> !op_i.upper)
  else $error("64-bit operation with the upper half selected");

  // Forwarding
  a_select_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q |-> $onehot({sel_exec, sel_wb, sel_written, sel_ram}))
  else $error("operand selects not one-hot");

  a_select_exec_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && sel_exec |-> (s3_row_q == s2_row_q))
  else $error("execute forward from another row");

  a_select_wb_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && sel_wb |-> wb_valid_q && (wb_row_q == s2_row_q))
  else $error("write-back forward from another row or an empty register");

  a_select_written_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && sel_written |-> written_valid_q && (written_row_q == s2_row_q))
  else $error("written-word forward from another row or an empty register");

  // The RAM returns the old word when a row is read and written on one edge.
  // Its data must never be used while a newer word of the row is in flight.
  a_ram_not_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && sel_ram |-> !(s3_live && (s3_row_q == s2_row_q)) &&
                              !(wb_valid_q && (wb_row_q == s2_row_q)) &&
                              !(written_valid_q && (written_row_q == s2_row_q)))
  else $error("stale RAM word selected for row %0d", s2_row_q);

  a_read_write_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_live && wb_valid_q && (s1_row_q == wb_row_q) |=> !sel_ram)
  else $error("read of a row under write not forwarded");

  // Result and write
  a_result_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(res_o.valid))
  else $error("result valid unknown");

  a_result_fields_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_o.valid |-> !$isunknown({res_o.req_id, res_o.rsp.status}))
  else $error("result fields unknown");

  a_ram_enables_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({s1_valid_q, wb_valid_q}))
  else $error("RAM read or write enable unknown");

  a_write_row_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_q |-> !$isunknown(wb_row_q))
  else $error("write row unknown");
`endif

endmodule
