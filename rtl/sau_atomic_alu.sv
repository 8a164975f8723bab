// ============================================================================
// sau_atomic_alu.sv
// Far atomic operations on one 64-bit word
// ============================================================================
module sau_atomic_alu
  import sau_pkg::*;
(
  input  sau_alu_ctrl_t             ctrl_i,
  input  logic          [DataW-1:0] old_i,
  input  logic          [DataW-1:0] operand_i,
  input  logic          [DataW-1:0] compare_i,
  output logic          [DataW-1:0] word_o
);

  localparam int unsigned HalfW        = DataW / 2;
  localparam int unsigned PrefixLevels = $clog2(DataW);

  logic [DataW-1:0] generate_bits      [PrefixLevels+1];
  logic [DataW-1:0] propagate_bits     [PrefixLevels+1];
  logic [DataW-1:0] sum;
  logic             less_low_unsigned;
  logic             less_high_unsigned;
  logic             less_low;
  logic             less_high;
  logic             equal_high;
  logic             less_whole;
  logic             old_less_low;
  logic             old_less_high;
  logic             cas_equal_low;
  logic             cas_equal_high;
  logic             cas_hit_low;
  logic             cas_hit_high;
  logic             take_operand_low;
  logic             take_operand_high;
  logic             take_old_low;
  logic             take_old_high;
  logic             unused_upper;

  // The half picks already hold the half of a 32-bit operation
  assign unused_upper = ctrl_i.upper;

  // ==========================================================================
  // Parallel-prefix adder
  // ==========================================================================
  // Written out as a Kogge-Stone network because synthesis maps a plain
  // 64-bit add to a ripple chain, and in the memory lane the loop from the
  // old word back into the old word has a single cycle. A 32-bit operation
  // needs no cut between the halves: the upper one adds zero below, and the
  // keep pick drops the upper half of the lower one.
  always_comb begin
    generate_bits[0]  = old_i & operand_i;
    propagate_bits[0] = old_i ^ operand_i;

    for (int unsigned level = 0; level < PrefixLevels; level++) begin
      for (int unsigned index = 0; index < DataW; index++) begin
        if (index >= (1 << level)) begin
          generate_bits[level+1][index] = generate_bits[level][index] ||
              (propagate_bits[level][index] && generate_bits[level][index-(1<<level)]);
          propagate_bits[level+1][index] = propagate_bits[level][index] &&
              propagate_bits[level][index-(1<<level)];
        end else begin
          generate_bits[level+1][index]  = generate_bits[level][index];
          propagate_bits[level+1][index] = propagate_bits[level][index];
        end
      end
    end

    sum = propagate_bits[0] ^ {generate_bits[PrefixLevels][DataW-2:0], 1'b0};
  end

  // ==========================================================================
  // Compares
  // ==========================================================================
  // Unsigned half compare
  // Reduced as a tree of (greater, equal) pairs, from bit pairs up to the
  // whole half. A plain compare in the lane's loop is mapped to a ripple
  // chain.
  function automatic logic half_less(logic [HalfW-1:0] left, logic [HalfW-1:0] right);
    logic [HalfW-1:0] greater;
    logic [HalfW-1:0] equal;

    greater = left & ~right;
    equal   = ~(left ^ right);
    for (int unsigned span = 1; span < HalfW; span *= 2) begin
      for (int unsigned index = 0; index + span < HalfW; index += 2 * span) begin
        greater[index] = greater[index+span] || (equal[index+span] && greater[index]);
        equal[index]   = equal[index+span] && equal[index];
      end
    end
    return !greater[0] && !equal[0];
  endfunction

  // Compare by halves
  // The 64-bit order is the upper half's order, signed or not, then the
  // unsigned order of the lower half.
  assign less_low_unsigned  = half_less(old_i[HalfW-1:0], operand_i[HalfW-1:0]);
  assign less_high_unsigned = half_less(old_i[DataW-1:HalfW], operand_i[DataW-1:HalfW]);
  assign equal_high         = old_i[DataW-1:HalfW] == operand_i[DataW-1:HalfW];

  always_comb begin
    less_low  = less_low_unsigned;
    less_high = less_high_unsigned;
    if (ctrl_i.is_signed && (old_i[HalfW-1] != operand_i[HalfW-1])) begin
      less_low = old_i[HalfW-1];
    end
    if (ctrl_i.is_signed && (old_i[DataW-1] != operand_i[DataW-1])) begin
      less_high = old_i[DataW-1];
    end
  end

  // Each half takes the order of its own width, so the late order drives
  // one half only.
  assign less_whole    = less_high || (equal_high && less_low_unsigned);
  assign old_less_low  = ctrl_i.size64 ? less_whole : less_low;
  assign old_less_high = ctrl_i.size64 ? less_whole : less_high;

  // CAS match, split per half in the same way
  assign cas_equal_low  = old_i[HalfW-1:0] == compare_i[HalfW-1:0];
  assign cas_equal_high = old_i[DataW-1:HalfW] == compare_i[DataW-1:HalfW];
  assign cas_hit_low    = cas_equal_low && (cas_equal_high || !ctrl_i.size64);
  assign cas_hit_high   = cas_equal_high && (cas_equal_low || !ctrl_i.size64);

  // ==========================================================================
  // Result word
  // ==========================================================================
  // Operand or old value, by the late compares
  assign take_operand_low = ctrl_i.low.swap || (ctrl_i.low.cas && cas_hit_low) ||
                            (ctrl_i.low.min && !old_less_low) || (ctrl_i.low.max && old_less_low);
  assign take_old_low = ctrl_i.low.keep || (ctrl_i.low.cas && !cas_hit_low) ||
                        (ctrl_i.low.min && old_less_low) || (ctrl_i.low.max && !old_less_low);
  assign take_operand_high = ctrl_i.high.swap || (ctrl_i.high.cas && cas_hit_high) ||
                             (ctrl_i.high.min && !old_less_high) ||
                             (ctrl_i.high.max && old_less_high);
  assign take_old_high = ctrl_i.high.keep || (ctrl_i.high.cas && !cas_hit_high) ||
                         (ctrl_i.high.min && old_less_high) || (ctrl_i.high.max && !old_less_high);

  // Half pick
  // One AND-OR level under one-hot picks
  assign word_o[HalfW-1:0] =
      ({HalfW{take_operand_low}} & operand_i[HalfW-1:0]) |
      ({HalfW{take_old_low}} & old_i[HalfW-1:0]) |
      ({HalfW{ctrl_i.low.add}} & sum[HalfW-1:0]) |
      ({HalfW{ctrl_i.low.bit_and}} & (old_i[HalfW-1:0] & operand_i[HalfW-1:0])) |
      ({HalfW{ctrl_i.low.bit_or}} & (old_i[HalfW-1:0] | operand_i[HalfW-1:0])) |
      ({HalfW{ctrl_i.low.bit_xor}} & (old_i[HalfW-1:0] ^ operand_i[HalfW-1:0]));
  assign word_o[DataW-1:HalfW] =
      ({HalfW{take_operand_high}} & operand_i[DataW-1:HalfW]) |
      ({HalfW{take_old_high}} & old_i[DataW-1:HalfW]) |
      ({HalfW{ctrl_i.high.add}} & sum[DataW-1:HalfW]) |
      ({HalfW{ctrl_i.high.bit_and}} & (old_i[DataW-1:HalfW] & operand_i[DataW-1:HalfW])) |
      ({HalfW{ctrl_i.high.bit_or}} & (old_i[DataW-1:HalfW] | operand_i[DataW-1:HalfW])) |
      ({HalfW{ctrl_i.high.bit_xor}} & (old_i[DataW-1:HalfW] ^ operand_i[DataW-1:HalfW]));

endmodule
