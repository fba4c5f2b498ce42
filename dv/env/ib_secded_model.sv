// ib_secded_model: the testbench's own Hsiao (39,32) SECDED code, built from its definition in
// the common-cells specification (doc/common_cells.rst, SECDED section): code word = {7 check
// bits, 32 data bits}; data bit j has the j-th 7-bit column of weight 3 in ascending order,
// skipping 7'h07, 7'h38 and 7'h43; check bit k has the unit column; check bit k is the even parity
// of the data bits whose column has bit k set. The columns are enumerated here, not copied from
// the RTL package, so that an error in either is caught by the other.
class ib_secded_model;

  bit [6:0] col[32];

  function new();
    int unsigned n = 0;
    for (int unsigned v = 0; v < 128; v++) begin
      if ($countones(v) == 3 && v != 7'h07 && v != 7'h38 && v != 7'h43) begin
        if (n < 32) col[n] = 7'(v);
        n++;
      end
    end
    if (n != 32) $fatal(1, "ib_secded_model: %0d columns instead of 32", n);
  endfunction

  function bit [6:0] check_bits(bit [31:0] data);
    bit [6:0] c = '0;
    for (int j = 0; j < 32; j++) begin
      if (data[j]) c ^= col[j];
    end
    return c;
  endfunction

  function bit [38:0] encode(bit [31:0] data);
    return {check_bits(data), data};
  endfunction

  function bit [6:0] syndrome(bit [38:0] code);
    return check_bits(code[31:0]) ^ code[38:32];
  endfunction

  // Decodes a code word: status 0 = clean, 1 = single error corrected, 2 = uncorrectable.
  function bit [31:0] decode(bit [38:0] code, output int unsigned status);
    bit [6:0] s = syndrome(code);
    status = 0;
    if (s == 0) return code[31:0];
    if ($countones(s) == 1) begin
      status = 1;  // a check bit flipped
      return code[31:0];
    end
    for (int j = 0; j < 32; j++) begin
      if (col[j] == s) begin
        status = 1;
        return code[31:0] ^ (32'h1 << j);
      end
    end
    status = 2;
    return code[31:0];
  endfunction

endclass : ib_secded_model
