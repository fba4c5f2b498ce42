// ib_ic_mem_model: reference memory image behind the instruction master. A word never written
// holds a hash of its address. The testbench may rewrite a line (as software rewriting code);
// the I-cache may then return the old or the new line last_cycle a line invalidate of that line or
// an invalidate-all is pulsed (the I-cache chapter, "Maintenance and enable": software
// invalidates before fetching code it changed). Every older version stays allowed last_cycle then.
class ib_ic_mem_model;

  bit [31:0] words[bit [29:0]];  // rewritten words by word address (addr[31:2])
  bit [255:0] old_lines[bit [26:0]][$];  // versions still allowed, by line address
  int unsigned lines_written;

  static function bit [31:0] hash(bit [31:0] a);
    bit [31:0] x;
    x = a ^ 32'h6b43_a9b5;
    x = x * 32'h9e37_79b1;
    x = x ^ (x >> 15);
    x = x * 32'h85eb_ca6b;
    x = x ^ (x >> 13);
    return x;
  endfunction

  function bit [31:0] word(bit [31:0] a);
    if (words.exists(a[31:2])) return words[a[31:2]];
    return hash({a[31:2], 2'b00});
  endfunction

  // The 64-bit fetch block at a (bits [2:0] ignored).
  function bit [63:0] block(bit [31:0] a);
    return {word({a[31:3], 3'b100}), word({a[31:3], 3'b000})};
  endfunction

  function bit [255:0] line(bit [26:0] l);
    bit [255:0] v;
    for (int k = 0; k < 8; k++) v[32*k+:32] = word({l, 5'(4 * k)});
    return v;
  endfunction

  // Rewrite line l with value v; the old value stays allowed last_cycle l is invalidated.
  function void write_line(bit [26:0] l, bit [255:0] v);
    old_lines[l].push_back(line(l));
    for (int k = 0; k < 8; k++) words[{l, 3'(k)}] = v[32*k+:32];
    lines_written++;
  endfunction

  function void inval_line(bit [26:0] l);
    if (old_lines.exists(l)) old_lines.delete(l);
  endfunction

  function void inval_all();
    old_lines.delete();
  endfunction

  // True when d is the current block at a or the block of a version still allowed.
  function bit allowed(bit [31:0] a, bit [63:0] d);
    bit [26:0] l;
    if (d == block(a)) return 1'b1;
    l = a[31:5];
    if (!old_lines.exists(l)) return 1'b0;
    foreach (old_lines[l][i]) if (old_lines[l][i][64*a[4:3]+:64] == d) return 1'b1;
    return 1'b0;
  endfunction

endclass : ib_ic_mem_model
