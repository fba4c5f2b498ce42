// ib_amo_alu: the operation of an atomic memory operation (RV32A AMO*.W).
// Function: new memory word from the old word and the rs2 operand: swap, add, xor, and, or,
//   signed and unsigned minimum and maximum.
// Latency: combinational (the caller registers the result before the write).
// Handshakes: none (combinational). A leaf datapath block: no Cfg parameter (it uses no
//   configuration field).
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

  // ---------------------------------------------------------------------------------------------
  // Assertions: the arithmetic operations against the language operators; a minimum or maximum
  // is one of the operands and lies on the correct side of both.
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    logic is_operand;
    is_operand = (result_o == old_i) || (result_o == src_i);
    if (!$isunknown({op_i, old_i, src_i})) begin
      unique case (op_i)
        AMO_SWAP: begin
          a_swap :
          assert (result_o == src_i)
          else $error("ib_amo_alu: swap result is not the operand");
        end
        AMO_ADD: begin
          a_add :
          assert (result_o == old_i + src_i)
          else $error("ib_amo_alu: add result wrong");
        end
        AMO_XOR, AMO_AND, AMO_OR: begin
          a_logic :
          assert (result_o == ((op_i == AMO_XOR) ? (old_i ^ src_i)
                               : (op_i == AMO_AND) ? (old_i & src_i) : (old_i | src_i)))
          else $error("ib_amo_alu: logic result wrong");
        end
        AMO_MIN, AMO_MAX: begin
          a_min_max_signed :
          assert (is_operand && ((op_i == AMO_MIN) ? ($signed(
              result_o
          ) <= $signed(
              old_i
          ) && $signed(
              result_o
          ) <= $signed(
              src_i
          )) : ($signed(
              result_o
          ) >= $signed(
              old_i
          ) && $signed(
              result_o
          ) >= $signed(
              src_i
          ))))
          else $error("ib_amo_alu: signed minimum or maximum wrong");
        end
        AMO_MINU, AMO_MAXU: begin
          a_min_max_unsigned :
          assert (is_operand && ((op_i == AMO_MINU)
              ? (result_o <= old_i && result_o <= src_i)
              : (result_o >= old_i && result_o >= src_i)))
          else $error("ib_amo_alu: unsigned minimum or maximum wrong");
        end
        default: ;
      endcase
    end
  end
`endif

endmodule : ib_amo_alu
