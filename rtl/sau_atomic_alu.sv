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

  logic             write_low;
  logic             write_high;
  logic [DataW-1:0] generate_bits      [PrefixLevels+1];
  logic [DataW-1:0] propagate_bits     [PrefixLevels+1];
  logic [DataW-1:0] sum;
  logic             less_low_unsigned;
  logic             less_high_unsigned;
  logic             less_low;
  logic             less_high;
  logic             equal_high;
  logic             old_less;
  logic             cas_hit;
  logic [DataW-1:0] value;

  assign write_low  = ctrl_i.size64 || !ctrl_i.upper;
  assign write_high = ctrl_i.size64 || ctrl_i.upper;

  // ==========================================================================
  // Parallel-prefix adder
  // ==========================================================================
  // Written out as a Kogge-Stone network because synthesis maps a plain
  // 64-bit add to a ripple chain, and in the memory lane the loop from the
  // old word back into the old word has a single cycle. A 32-bit operation
  // needs no cut between the halves: the upper one adds zero below, and the
  // merge drops the upper half of the lower one.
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

  always_comb begin
    if (ctrl_i.size64) begin
      old_less = less_high || (equal_high && less_low_unsigned);
    end else if (ctrl_i.upper) begin
      old_less = less_high;
    end else begin
      old_less = less_low;
    end
  end

  // CAS match over the written halves
  assign cas_hit = (!write_low || (old_i[HalfW-1:0] == compare_i[HalfW-1:0])) &&
                   (!write_high || (old_i[DataW-1:HalfW] == compare_i[DataW-1:HalfW]));

  // ==========================================================================
  // Result word
  // ==========================================================================
  // Function select
  always_comb begin
    case (ctrl_i.fn)
      ALU_ADD:  value = sum;
      ALU_AND:  value = old_i & operand_i;
      ALU_OR:   value = old_i | operand_i;
      ALU_XOR:  value = old_i ^ operand_i;
      ALU_SWAP: value = operand_i;
      ALU_CAS:  value = cas_hit ? operand_i : old_i;
      ALU_MIN:  value = old_less ? old_i : operand_i;
      ALU_MAX:  value = old_less ? operand_i : old_i;
      default:  value = old_i;
    endcase
  end

  // Half merge
  assign word_o[HalfW-1:0]     = write_low ? value[HalfW-1:0] : old_i[HalfW-1:0];
  assign word_o[DataW-1:HalfW] = write_high ? value[DataW-1:HalfW] : old_i[DataW-1:HalfW];

endmodule
