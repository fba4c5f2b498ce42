// ib_hsiao_model: independent reference of the Hsiao (39,32) SECDED code, built from the code's
// definition in the common-cells document (data columns: the 7-bit values of weight 3 in
// ascending order without 7'h07, 7'h38 and 7'h43; check columns: unit vectors), not from the
// RTL's table. It checks the Hsiao properties of the matrix and computes code words and
// syndromes as matrix-vector products over GF(2).
class ib_hsiao_model;

  localparam int unsigned DataW = 32;
  localparam int unsigned CheckW = 7;
  localparam int unsigned CodeW = 39;

  bit [CheckW-1:0] col[CodeW];  // column j: syndrome of a flip of code bit j

  function new();
    int unsigned n;
    n = 0;
    for (int unsigned v = 0; v < 128; v++) begin
      if ($countones(v[6:0]) == 3 && v != 'h07 && v != 'h38 && v != 'h43) begin
        col[n] = v[6:0];
        n++;
      end
    end
    if (n != DataW) $fatal(1, "FAIL secded: model built %0d data columns", n);
    for (int unsigned k = 0; k < CheckW; k++) begin
      col[DataW+k]    = '0;
      col[DataW+k][k] = 1'b1;
    end
  endfunction

  // Returns an empty string when the matrix has the Hsiao properties, else the reason.
  function string check_properties();
    int unsigned row_w [CheckW];
    int unsigned min_w;
    int unsigned max_w;
    for (int unsigned j = 0; j < CodeW; j++) begin
      if ($countones(col[j]) % 2 != 1) return $sformatf("column %0d has even weight", j);
      if (j < DataW && $countones(col[j]) != 3) return $sformatf("data column %0d weight", j);
      if (j >= DataW && $countones(col[j]) != 1) return $sformatf("check column %0d weight", j);
      for (int unsigned i = 0; i < j; i++) begin
        if (col[i] == col[j]) return $sformatf("columns %0d and %0d equal", i, j);
      end
    end
    for (int unsigned k = 0; k < CheckW; k++) begin
      row_w[k] = 0;
      for (int unsigned j = 0; j < DataW; j++) row_w[k] += col[j][k];
    end
    min_w = row_w[0];
    max_w = row_w[0];
    foreach (row_w[k]) begin
      if (row_w[k] < min_w) min_w = row_w[k];
      if (row_w[k] > max_w) max_w = row_w[k];
    end
    if (max_w - min_w > 1) return $sformatf("rows not balanced: %0d..%0d", min_w, max_w);
    return "";
  endfunction

  // H x word over GF(2).
  function bit [CheckW-1:0] syndrome(bit [CodeW-1:0] word);
    bit [CheckW-1:0] s;
    s = '0;
    for (int unsigned j = 0; j < CodeW; j++) begin
      if (word[j]) s ^= col[j];
    end
    return s;
  endfunction

  // The code word of data: check bits chosen so that the syndrome is zero.
  function bit [CodeW-1:0] encode(bit [DataW-1:0] data);
    bit [CheckW-1:0] c;
    c = syndrome({7'd0, data});
    return {c, data};
  endfunction

  // Index of the code bit whose column equals s, or -1.
  function int find_column(bit [CheckW-1:0] s);
    for (int j = 0; j < CodeW; j++) begin
      if (col[j] == s) return j;
    end
    return -1;
  endfunction

endclass : ib_hsiao_model
