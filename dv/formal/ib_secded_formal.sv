// ib_secded_formal: proof harness of the SECDED pair ib_secded_enc + ib_secded_dec for
// SymbiYosys: any data word is encoded, then zero, one or two bits of the 39-bit code word at
// free positions are flipped, and the decoder's answer is checked. Properties (immediate
// assertions, the form the proof flow accepts; the same properties follow as concurrent SVA for
// the simulator, where tb_formal_sva drives the inputs at random):
//   no false error: no flip gives the data back with neither error flag;
//   single error corrected: one flip at any position gives the data back, single_err_o only;
//   double error detected: two flips at different positions give double_err_o only.
module ib_secded_formal (
    input logic        clk_i,    // clock of the concurrent SVA (unused by the proof)
    input logic [31:0] data_i,   // free data word
    input logic [ 1:0] nflip_i,  // number of flipped bits (0, 1, 2)
    input logic [ 5:0] pos_a_i,  // first flipped bit of the code word
    input logic [ 5:0] pos_b_i   // second flipped bit
);

  localparam int unsigned CodeW = ib_secded_pkg::CodeW;

  logic [CodeW-1:0] code;
  logic [CodeW-1:0] flip_mask;
  logic [CodeW-1:0] received;
  logic [     31:0] data;
  logic [      6:0] syndrome;
  logic             single_err;
  logic             double_err;

  ib_secded_enc u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  always_comb begin
    flip_mask = '0;
    if (nflip_i >= 2'd1) flip_mask[pos_a_i] = 1'b1;
    if (nflip_i == 2'd2) flip_mask[pos_b_i] = 1'b1;
  end
  assign received = code ^ flip_mask;

  ib_secded_dec u_dec (
      .code_i      (received),
      .data_o      (data),
      .syndrome_o  (syndrome),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  logic unused_syndrome;
  assign unused_syndrome = ^syndrome;

  // Legal inputs: positions inside the code word, two different positions for a double flip.
  logic legal;
  assign legal = (nflip_i != 2'd3) && (32'(pos_a_i) < CodeW) && (32'(pos_b_i) < CodeW)
      && (nflip_i != 2'd2 || pos_a_i != pos_b_i);

  always_comb begin
    a_legal : assume (legal);
    p_clean : assert (nflip_i != 2'd0 || (data == data_i && !single_err && !double_err));
    p_single : assert (nflip_i != 2'd1 || (data == data_i && single_err && !double_err));
    p_double : assert (nflip_i != 2'd2 || (double_err && !single_err));
  end

`ifndef FORMAL
  s_clean :
  assert property (@(posedge clk_i) legal && nflip_i == 2'd0 |->
                   data == data_i && !single_err && !double_err);
  s_single :
  assert property (@(posedge clk_i) legal && nflip_i == 2'd1 |->
                   data == data_i && single_err && !double_err);
  s_double :
  assert property (@(posedge clk_i) legal && nflip_i == 2'd2 |-> double_err && !single_err);
`endif

endmodule : ib_secded_formal
