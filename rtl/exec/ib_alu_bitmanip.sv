// ib_alu_bitmanip: bit-manipulation operations of the ALU that need neither the adder nor the
//   shifter.
// Function: Zbb CLZ, CTZ (one leading-zero counter, CTZ on the bit-reversed operand), CPOP (adder
//   tree), SEXT.B, SEXT.H, ZEXT.H, ORC.B, REV8; Zbkb BREV8, ZIP, UNZIP, PACK, PACKH; Zbs BCLR,
//   BSET, BINV (one-hot mask from b[4:0]) and BEXT. result_o is don't care for other operations.
// Latency: combinational.
// Handshakes: none (combinational). A leaf datapath block of ib_alu: no Cfg parameter (it uses
//   no configuration field).
module ib_alu_bitmanip
  import ib_pkg::*;
(
    // Operation and operands
    input  ib_alu_op_e        op_i,
    input  logic       [31:0] a_i,
    input  logic       [15:0] b_i,      // operand b: rs2 [15:0] or the bit index in [4:0]
    // Result
    output logic       [31:0] result_o
);

  localparam int unsigned XlenHalf = 16;

  // Leading / trailing zeros
  logic [31:0] a_rev;
  logic [31:0] lzc_in;
  logic [ 5:0] lzc_cnt;
  logic        lzc_empty;

  always_comb begin
    for (int unsigned i = 0; i < 32; i++) begin
      a_rev[i] = a_i[31-i];
    end
  end

  assign lzc_in = (op_i == ALU_CTZ) ? a_rev : a_i;

  ib_lzc #(
      .Width   (32),
      .Trailing(1'b0)
  ) u_lzc (
      .in_i   (lzc_in),
      .cnt_o  (lzc_cnt),
      .empty_o(lzc_empty)
  );

  // Population count: adder tree of 2, 3, 4, 5 and 6-bit sums
  logic [15:0][1:0] pop_l1;
  logic [ 7:0][2:0] pop_l2;
  logic [ 3:0][3:0] pop_l3;
  logic [ 1:0][4:0] pop_l4;
  logic [ 5:0]      pop_cnt;

  always_comb begin
    for (int unsigned i = 0; i < 16; i++) begin
      pop_l1[i] = {1'b0, a_i[2*i]} + {1'b0, a_i[2*i+1]};
    end
    for (int unsigned i = 0; i < 8; i++) begin
      pop_l2[i] = {1'b0, pop_l1[2*i]} + {1'b0, pop_l1[2*i+1]};
    end
    for (int unsigned i = 0; i < 4; i++) begin
      pop_l3[i] = {1'b0, pop_l2[2*i]} + {1'b0, pop_l2[2*i+1]};
    end
    for (int unsigned i = 0; i < 2; i++) begin
      pop_l4[i] = {1'b0, pop_l3[2*i]} + {1'b0, pop_l3[2*i+1]};
    end
    pop_cnt = {1'b0, pop_l4[0]} + {1'b0, pop_l4[1]};
  end

  // Byte-wise operations and permutations
  logic [31:0] orc_b;
  logic [31:0] rev8;
  logic [31:0] brev8;
  logic [31:0] zip;
  logic [31:0] unzip;

  always_comb begin
    for (int unsigned byte_i = 0; byte_i < 4; byte_i++) begin
      orc_b[8*byte_i+:8] = {8{|a_i[8*byte_i+:8]}};
      rev8[8*byte_i+:8]  = a_i[8*(3-byte_i)+:8];
      for (int unsigned bit_i = 0; bit_i < 8; bit_i++) begin
        brev8[8*byte_i+bit_i] = a_i[8*byte_i+7-bit_i];
      end
    end
    for (int unsigned i = 0; i < XlenHalf; i++) begin
      zip[2*i]          = a_i[i];
      zip[2*i+1]        = a_i[i+XlenHalf];
      unzip[i]          = a_i[2*i];
      unzip[i+XlenHalf] = a_i[2*i+1];
    end
  end

  // Single-bit operations
  logic [31:0] bit_mask;
  assign bit_mask = 32'd1 << b_i[4:0];

  always_comb begin
    unique case (op_i)
      ALU_CLZ, ALU_CTZ: result_o = {26'd0, lzc_cnt};
      ALU_CPOP:         result_o = {26'd0, pop_cnt};
      ALU_SEXTB:        result_o = {{24{a_i[7]}}, a_i[7:0]};
      ALU_SEXTH:        result_o = {{16{a_i[15]}}, a_i[15:0]};
      ALU_ZEXTH:        result_o = {16'd0, a_i[15:0]};
      ALU_ORCB:         result_o = orc_b;
      ALU_REV8:         result_o = rev8;
      ALU_BREV8:        result_o = brev8;
      ALU_ZIP:          result_o = zip;
      ALU_UNZIP:        result_o = unzip;
      ALU_PACK:         result_o = {b_i[15:0], a_i[15:0]};
      ALU_PACKH:        result_o = {16'd0, b_i[7:0], a_i[7:0]};
      ALU_BCLR:         result_o = a_i & ~bit_mask;
      ALU_BSET:         result_o = a_i | bit_mask;
      ALU_BINV:         result_o = a_i ^ bit_mask;
      ALU_BEXT:         result_o = {31'd0, a_i[b_i[4:0]]};
      default:          result_o = '0;
    endcase
  end

  // The count is 32 exactly when the operand is zero.
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(lzc_in)) begin
      a_lzc_empty :
      assert final (lzc_empty == (lzc_cnt == 6'd32))
      else $error("ib_alu_bitmanip: zero count and empty flag disagree");
    end
  end
`endif

endmodule : ib_alu_bitmanip
