// ib_secded_enc: Hsiao (39,32) SECDED encoder (matrix in ib_secded_pkg).
// Function: code_o = {check, data_i}; check bit k is the even parity of the data bits in row k of
// the parity-check matrix. Combinational, no latency: seven XOR trees of 13 or 14 inputs.
// Assertions: the cell has no clock, so it carries deferred immediate assertions.
module ib_secded_enc (
    // Data in
    input  logic [ib_secded_pkg::DataW-1:0] data_i,  // data word
    // Code word out
    output logic [ib_secded_pkg::CodeW-1:0] code_o   // [31:0] data, [38:32] check bits
);

  logic [ib_secded_pkg::CheckW-1:0] check;

  always_comb begin
    for (int unsigned k = 0; k < ib_secded_pkg::CheckW; k++) begin
      check[k] = ^(data_i & ib_secded_pkg::ib_secded_row(3'(k)));
    end
  end

  assign code_o = {check, data_i};

`ifndef SYNTHESIS
  // Column form of the same matrix: the check bits equal the XOR of the columns of the set data
  // bits, so the code word has a zero syndrome.
  logic [ib_secded_pkg::CheckW-1:0] check_by_col;
  always_comb begin
    check_by_col = '0;
    for (int unsigned j = 0; j < ib_secded_pkg::DataW; j++) begin
      if (data_i[j]) begin
        check_by_col = check_by_col ^ ib_secded_pkg::HsiaoDataCol[j];
      end
    end
  end

  always_comb begin
    a_zero_syndrome :
    assert final ($isunknown(data_i) || check_by_col == code_o[38:32])
    else $error("ib_secded_enc: check bits %h, columns give %h", code_o[38:32], check_by_col);
  end
`endif

endmodule : ib_secded_enc
