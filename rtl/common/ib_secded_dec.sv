// ib_secded_dec: Hsiao (39,32) SECDED decoder (matrix in ib_secded_pkg).
// Function: syndrome_o = received check bits ^ check bits recomputed from the received data.
//   zero syndrome: no error;
//   syndrome equal to a data column: single error in that data bit, corrected in data_o;
//   syndrome of weight 1: single error in a check bit, data_o unchanged;
//   single_err_o: one of the two single-error cases (corrected);
//   double_err_o: any other non-zero syndrome (even weight: two flips; odd weight matching no
//                 column: three or more flips). data_o is then the uncorrected received data.
// Combinational, no latency: seven XOR trees, 32 seven-bit compares and the correcting XOR.
// Assertions: the cell has no clock, so it carries deferred immediate assertions.
module ib_secded_dec (
    // Code word in
    input  logic [ib_secded_pkg::CodeW-1:0] code_i,        // [31:0] data, [38:32] check bits
    // Decoded word out
    output logic [                    31:0] data_o,        // corrected data
    output logic [                     6:0] syndrome_o,    // syndrome (zero: no error)
    output logic                            single_err_o,  // single-bit error, corrected
    output logic                            double_err_o   // uncorrectable error, data_o unusable
);

  localparam int unsigned DataW = ib_secded_pkg::DataW;
  localparam int unsigned CheckW = ib_secded_pkg::CheckW;

  logic [CheckW-1:0] syndrome;
  logic [ DataW-1:0] flip;  // data bit whose column equals the syndrome
  logic              check_err;  // syndrome of weight 1: a check bit flipped

  always_comb begin
    for (int unsigned k = 0; k < CheckW; k++) begin
      syndrome[k] = code_i[DataW+k] ^ (^(code_i[DataW-1:0] & ib_secded_pkg::ib_secded_row(3'(k))));
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < DataW; j++) begin
      flip[j] = (syndrome == ib_secded_pkg::HsiaoDataCol[j]);
    end
  end

  assign check_err    = (syndrome != '0) && ((syndrome & (syndrome - CheckW'(1))) == '0);
  assign data_o       = code_i[DataW-1:0] ^ flip;
  assign syndrome_o   = syndrome;
  assign single_err_o = (|flip) || check_err;
  assign double_err_o = (syndrome != '0) && !single_err_o;

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(code_i)) begin
      a_err_exclusive :
      assert final (!(single_err_o && double_err_o))
      else $error("ib_secded_dec: single and double error at once");
      a_flip_onehot :
      assert final ($onehot0(flip))
      else $error("ib_secded_dec: more than one data bit corrected");
      a_clean_no_err :
      assert final ((syndrome != '0) || (!single_err_o && !double_err_o))
      else $error("ib_secded_dec: error flag with zero syndrome");
      a_even_is_double :
      assert final (!(syndrome != '0 && !(^syndrome)) || double_err_o)
      else $error("ib_secded_dec: even-weight syndrome %h not flagged uncorrectable", syndrome);
    end
  end
`endif

endmodule : ib_secded_dec
