// ib_alu: one ALU pipe of the EX stage (instanced once per slot).
// Function: every ib_alu_op_e operation: RV32I arithmetic, logic, shifts and compares, LUI
//   (PASS_B), Zba, Zbb, Zbs, Zbkb and Zicond. One 33-bit adder serves ADD, SUB, SLT, SLTU,
//   MIN/MAX and SH1ADD..SH3ADD; one funnel shifter (ib_alu_shift) serves shifts and rotates;
//   ib_alu_bitmanip holds bit counts, permutations and single-bit operations. Operand selection
//   (rs1 / pc / zero, rs2 / immediate) is done by the caller; shift amounts are b_i[4:0].
// Latency: combinational.
// Handshakes: none (combinational). A leaf datapath block: no Cfg parameter (it uses no
//   configuration field; its ports are fixed by ib_ex_stage).
module ib_alu
  import ib_pkg::*;
(
    // Operation and operands
    input  ib_alu_op_e        op_i,     // operation
    input  logic       [31:0] a_i,      // operand a (rs1, pc or zero)
    input  logic       [31:0] b_i,      // operand b (rs2 or immediate)
    // Result
    output logic       [31:0] result_o
);

  // ---------------------------------------------------------------------------------------------
  // Adder: a' + b' + cin over 33 bits, where a' is a shifted for SH1ADD..SH3ADD and b' is ~b with
  // cin = 1 for the subtracting operations. The compare extends both operands (sign or zero) to
  // 33 bits, so bit 32 of the difference is the less-than result. The carry-in is an extra low
  // bit of a single 34-bit addition.
  // ---------------------------------------------------------------------------------------------
  logic        subtract;
  logic        signed_cmp;
  logic [31:0] add_a;
  logic [33:0] add_x;
  logic [33:0] add_y;
  // Bit 0 of the sum only carries the carry-in into bit 1.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [33:0] add_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] sum;
  logic        less;

  always_comb begin
    subtract   = 1'b0;
    signed_cmp = 1'b0;
    add_a      = a_i;
    unique case (op_i)
      ALU_SUB, ALU_SLTU, ALU_MINU, ALU_MAXU: subtract = 1'b1;
      ALU_SLT, ALU_MIN, ALU_MAX: begin
        subtract   = 1'b1;
        signed_cmp = 1'b1;
      end
      ALU_SH1ADD:                            add_a = {a_i[30:0], 1'b0};
      ALU_SH2ADD:                            add_a = {a_i[29:0], 2'b00};
      ALU_SH3ADD:                            add_a = {a_i[28:0], 3'b000};
      default:                               ;
    endcase
  end

  assign add_x   = {signed_cmp && a_i[31], add_a, 1'b1};
  assign add_y   = {{signed_cmp && b_i[31], b_i} ^ {33{subtract}}, subtract};
  assign add_sum = add_x + add_y;
  assign sum     = add_sum[32:1];
  assign less    = add_sum[33];

  // ---------------------------------------------------------------------------------------------
  // Shifter and rotator
  // ---------------------------------------------------------------------------------------------
  logic        shift_left;
  logic        shift_rotate;
  logic [31:0] shift_result;

  assign shift_left   = (op_i == ALU_SLL) || (op_i == ALU_ROL);
  assign shift_rotate = (op_i == ALU_ROL) || (op_i == ALU_ROR);

  ib_alu_shift u_shift (
      .left_i  (shift_left),
      .rotate_i(shift_rotate),
      .arith_i (op_i == ALU_SRA),
      .a_i     (a_i),
      .amt_i   (b_i[4:0]),
      .result_o(shift_result)
  );

  // ---------------------------------------------------------------------------------------------
  // Logic unit (b inverted for ANDN, ORN, XNOR)
  // ---------------------------------------------------------------------------------------------
  logic [31:0] logic_b;
  logic [31:0] logic_result;

  assign logic_b = ((op_i == ALU_ANDN) || (op_i == ALU_ORN) || (op_i == ALU_XNOR)) ? ~b_i : b_i;

  always_comb begin
    unique case (op_i)
      ALU_AND, ALU_ANDN: logic_result = a_i & logic_b;
      ALU_OR, ALU_ORN:   logic_result = a_i | logic_b;
      default:           logic_result = a_i ^ logic_b;  // XOR, XNOR
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Bit manipulation and Zicond
  // ---------------------------------------------------------------------------------------------
  logic [31:0] bitmanip_result;
  logic        b_zero;

  ib_alu_bitmanip u_bitmanip (
      .op_i    (op_i),
      .a_i     (a_i),
      .b_i     (b_i[15:0]),
      .result_o(bitmanip_result)
  );

  assign b_zero = (b_i == 32'd0);

  // ---------------------------------------------------------------------------------------------
  // Result multiplexer
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    unique case (op_i)
      ALU_ADD, ALU_SUB, ALU_SH1ADD, ALU_SH2ADD, ALU_SH3ADD:  result_o = sum;
      ALU_SLT, ALU_SLTU:                                     result_o = {31'd0, less};
      ALU_MIN, ALU_MINU:                                     result_o = less ? a_i : b_i;
      ALU_MAX, ALU_MAXU:                                     result_o = less ? b_i : a_i;
      ALU_SLL, ALU_SRL, ALU_SRA, ALU_ROL, ALU_ROR:           result_o = shift_result;
      ALU_AND, ALU_OR, ALU_XOR, ALU_ANDN, ALU_ORN, ALU_XNOR: result_o = logic_result;
      ALU_PASS_B:                                            result_o = b_i;
      ALU_CZERO_EQZ:                                         result_o = b_zero ? 32'd0 : a_i;
      ALU_CZERO_NEZ:                                         result_o = b_zero ? a_i : 32'd0;
      default:                                               result_o = bitmanip_result;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions: the adder, compare, logic and Zicond results against the operations written
  // directly with the language operators (the shifter and bitmanip blocks check their own).
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    logic        checked;
    logic [31:0] expected;
    logic        lt_s;
    logic        lt_u;
    lt_s     = $signed(a_i) < $signed(b_i);
    lt_u     = a_i < b_i;
    checked  = 1'b1;
    expected = '0;
    unique case (op_i)
      ALU_ADD:       expected = a_i + b_i;
      ALU_SUB:       expected = a_i - b_i;
      ALU_SH1ADD:    expected = (a_i << 1) + b_i;
      ALU_SH2ADD:    expected = (a_i << 2) + b_i;
      ALU_SH3ADD:    expected = (a_i << 3) + b_i;
      ALU_SLT:       expected = {31'd0, lt_s};
      ALU_SLTU:      expected = {31'd0, lt_u};
      ALU_MIN:       expected = lt_s ? a_i : b_i;
      ALU_MAX:       expected = lt_s ? b_i : a_i;
      ALU_MINU:      expected = lt_u ? a_i : b_i;
      ALU_MAXU:      expected = lt_u ? b_i : a_i;
      ALU_AND:       expected = a_i & b_i;
      ALU_OR:        expected = a_i | b_i;
      ALU_XOR:       expected = a_i ^ b_i;
      ALU_ANDN:      expected = a_i & ~b_i;
      ALU_ORN:       expected = a_i | ~b_i;
      ALU_XNOR:      expected = ~(a_i ^ b_i);
      ALU_PASS_B:    expected = b_i;
      ALU_CZERO_EQZ: expected = (b_i == '0) ? '0 : a_i;
      ALU_CZERO_NEZ: expected = (b_i != '0) ? '0 : a_i;
      default:       checked = 1'b0;
    endcase
    if (checked && !$isunknown({op_i, a_i, b_i})) begin
      a_alu_result :
      assert (result_o == expected)
      else $error("ib_alu: op %s result %h, expected %h", op_i.name(), result_o, expected);
    end
  end
`endif

endmodule : ib_alu
