// ib_amo_alu: the operation of an atomic memory operation (RV32A AMO*.W).
// Function: new memory word from the old word and the rs2 operand: swap, add, xor, and, or,
//   signed and unsigned minimum and maximum.
// Latency: combinational (the caller registers the result before the write).
// Handshakes: none.
module ib_amo_alu
  import ib_pkg::*;
(
    input  ib_amo_op_e        op_i,
    input  logic       [31:0] old_i,    // word read from memory
    input  logic       [31:0] src_i,    // rs2
    output logic       [31:0] result_o  // word to write
);

  logic old_lt_src_signed;
  logic old_lt_src_unsigned;

  assign old_lt_src_signed   = $signed(old_i) < $signed(src_i);
  assign old_lt_src_unsigned = old_i < src_i;

  always_comb begin
    unique case (op_i)
      AMO_SWAP: result_o = src_i;
      AMO_ADD:  result_o = old_i + src_i;
      AMO_XOR:  result_o = old_i ^ src_i;
      AMO_AND:  result_o = old_i & src_i;
      AMO_OR:   result_o = old_i | src_i;
      AMO_MIN:  result_o = old_lt_src_signed ? old_i : src_i;
      AMO_MAX:  result_o = old_lt_src_signed ? src_i : old_i;
      AMO_MINU: result_o = old_lt_src_unsigned ? old_i : src_i;
      AMO_MAXU: result_o = old_lt_src_unsigned ? src_i : old_i;
      default:  result_o = src_i;
    endcase
  end

endmodule : ib_amo_alu
