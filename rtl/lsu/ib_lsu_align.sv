// ib_lsu_align: WB-stage load result of the load-store unit.
// Function: selects the byte, halfword or word of a load from the 32-bit word as read (shift
//   right by 8 x address bits [1:0]) and sign- or zero-extends it to 32 bits.
// Latency: combinational.
// Handshakes: none (combinational). A leaf datapath block: no Cfg parameter (it uses no
//   configuration field).
module ib_lsu_align
  import ib_pkg::*;
(
    input  logic         [31:0] word_i,      // 32-bit word as read, lane-aligned
    input  logic         [ 1:0] offset_i,    // address bits [1:0]
    input  ib_mem_size_e        size_i,
    input  logic                unsigned_i,  // LBU, LHU
    output logic         [31:0] result_o
);

  logic [31:0] shifted;

  always_comb begin
    unique case (offset_i)
      2'd0:    shifted = word_i;
      2'd1:    shifted = {8'h00, word_i[31:8]};
      2'd2:    shifted = {16'h0000, word_i[31:16]};
      default: shifted = {24'h00_0000, word_i[31:24]};
    endcase
  end

  always_comb begin
    unique case (size_i)
      SIZE_B:  result_o = {{24{shifted[7] & ~unsigned_i}}, shifted[7:0]};
      SIZE_H:  result_o = {{16{shifted[15] & ~unsigned_i}}, shifted[15:0]};
      default: result_o = shifted;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions: the selected bytes are those at the offset, and the bits above the access are
  // all the sign bit (signed) or zero (unsigned).
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    logic [31:0] at_offset;
    logic        sign_b;
    logic        sign_h;
    at_offset = word_i >> {offset_i, 3'b000};
    sign_b    = word_i[{offset_i, 3'b111}] && !unsigned_i;
    sign_h    = at_offset[15] && !unsigned_i;
    if (!$isunknown({word_i, offset_i, size_i, unsigned_i})) begin
      unique case (size_i)
        SIZE_B: begin
          a_byte :
          assert ((result_o[7:0] == at_offset[7:0]) && (result_o[31:8] == {24{sign_b}}))
          else $error("ib_lsu_align: byte result %h wrong", result_o);
        end
        SIZE_H: begin
          a_half :
          assert ((result_o[15:0] == at_offset[15:0]) && (result_o[31:16] == {16{sign_h}}))
          else $error("ib_lsu_align: halfword result %h wrong", result_o);
        end
        default: begin
          a_word :
          assert (result_o == at_offset)
          else $error("ib_lsu_align: word result %h wrong", result_o);
        end
      endcase
    end
  end
`endif

endmodule : ib_lsu_align
