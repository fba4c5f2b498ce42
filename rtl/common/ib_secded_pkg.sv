// ib_secded_pkg: parity-check matrix of the Hsiao (39,32) SECDED code used by ib_secded_enc and
// ib_secded_dec (TCM and D-cache data words). Constants and pure functions only: no logic.
// Code word layout: data bits in [31:0], check bits in [38:32]. Column j of the 7 x 39 matrix H
// is the syndrome of a flip of code bit j:
//   data bit j (j < 32): HsiaoDataCol[j], weight 3;
//   check bit k (code bit 32 + k): the unit vector with only bit k set, weight 1.
// The 32 data columns are the 7-bit values of weight 3 in ascending order, leaving out 7'h07,
// 7'h38 and 7'h43 (of the 35 such values); this leaves row weights 13, 13, 14, 14, 14, 14, 14
// over the data bits. The table is written by hand: no generator.
// All columns are odd and distinct: a single flip gives its own column, a double flip gives a
// non-zero even-weight syndrome.
package ib_secded_pkg;

  localparam int unsigned DataW = 32;
  localparam int unsigned CheckW = 7;
  localparam int unsigned CodeW = DataW + CheckW;

  localparam logic [CheckW-1:0] HsiaoDataCol[DataW] = '{
      7'h0b,
      7'h0d,
      7'h0e,
      7'h13,
      7'h15,
      7'h16,
      7'h19,
      7'h1a,
      7'h1c,
      7'h23,
      7'h25,
      7'h26,
      7'h29,
      7'h2a,
      7'h2c,
      7'h31,
      7'h32,
      7'h34,
      7'h45,
      7'h46,
      7'h49,
      7'h4a,
      7'h4c,
      7'h51,
      7'h52,
      7'h54,
      7'h58,
      7'h61,
      7'h62,
      7'h64,
      7'h68,
      7'h70
  };

  // Row k of H over the data bits: the data bits that check bit k covers.
  function automatic logic [DataW-1:0] ib_secded_row(logic [2:0] k);
    logic [DataW-1:0] row;
    for (int unsigned j = 0; j < DataW; j++) begin
      row[j] = HsiaoDataCol[j][k];
    end
    return row;
  endfunction

endpackage : ib_secded_pkg
