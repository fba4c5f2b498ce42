// ib_alu_shift: shared shifter and rotator of the ALU.
// Function: SLL, SRL, SRA, ROL and ROR of a_i by amt_i[4:0], built as one 63-bit funnel shifter
//   that only shifts right. Right operations shift {upper, a} right by amt; left operations place
//   a one bit higher ({a, lower}, with lower = 0 or a[31:1]) and shift right by ~amt, which is a
//   left shift by amt. No reversal multiplexers are needed.
// Latency: combinational (five multiplexer levels after the operand selection).
// Handshakes: none (combinational). A leaf datapath block of ib_alu: no Cfg parameter (it uses
//   no configuration field).
module ib_alu_shift (
    // Operation
    input  logic        left_i,    // SLL, ROL
    input  logic        rotate_i,  // ROL, ROR
    input  logic        arith_i,   // SRA (ignored for left and rotate)
    // Operands
    input  logic [31:0] a_i,       // value to shift
    input  logic [ 4:0] amt_i,     // shift amount
    // Result
    output logic [31:0] result_o
);

  logic [30:0] upper;  // bits [62:32] of the funnel
  logic [31:0] lower;  // bits [31:0] of the funnel
  logic [ 4:0] amt;
  logic [62:0] funnel;

  always_comb begin
    if (left_i) begin
      upper = a_i[31:1];
      lower = {a_i[0], rotate_i ? a_i[31:1] : 31'd0};
      amt   = ~amt_i;
    end else begin
      upper = rotate_i ? a_i[30:0] : {31{arith_i && a_i[31]}};
      lower = a_i;
      amt   = amt_i;
    end
  end

  assign funnel   = {upper, lower};
  assign result_o = 32'(funnel >> amt);

  // ---------------------------------------------------------------------------------------------
  // Assertions: the result equals the operation written directly with the language operators.
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    logic [63:0] doubled;
    logic [31:0] expected;
    doubled = {a_i, a_i};
    if (rotate_i && left_i) expected = 32'((doubled << amt_i) >> 32);
    else if (rotate_i) expected = 32'(doubled >> amt_i);
    else if (left_i) expected = a_i << amt_i;
    else if (arith_i) expected = 32'($signed(a_i) >>> amt_i);
    else expected = a_i >> amt_i;
    if (!$isunknown({left_i, rotate_i, arith_i, a_i, amt_i})) begin
      a_shift_result :
      assert (result_o == expected)
      else $error("ib_alu_shift: result %h, expected %h", result_o, expected);
    end
  end
`endif

endmodule : ib_alu_shift
