// ib_axi_mem_peer: another master on the memory behind the AXI memory models, sharing a list of
// 32-bit words with the core. When the data master's exclusive read of a shared word is accepted
// (the driver calls on_excl_read), it increments that word with pct percent (read, add one,
// write through ib_axi_mem, which clears the exclusive monitors that hold it), before the read's
// data is sent: the read returns the new value and the exclusive write of that pair fails, as
// the AXI rules require. wrote() is called for every byte it writes (the environment passes it
// on to the reference model). n_inc counts its increments per word.
class ib_axi_mem_peer;

  ib_axi_mem mem;
  bit [31:0] words[$];
  int unsigned pct = 0;
  int unsigned n_inc[bit [31:0]];
  int unsigned n_total;

  function new(ib_axi_mem mem);
    this.mem = mem;
  endfunction

  function bit shares(bit [31:0] a);
    foreach (words[i]) if (words[i] == (a & ~32'h3)) return 1'b1;
    return 1'b0;
  endfunction

  // Called for each byte written (override to follow the writes).
  virtual function void wrote(bit [31:0] addr, bit [7:0] data);
  endfunction

  function void on_excl_read(bit [31:0] addr);
    bit [31:0] a = addr & ~32'h3;
    bit [31:0] v;
    if (!shares(a) || ($urandom % 100) >= pct) return;
    v = mem.read32(a) + 1;
    for (int unsigned b = 0; b < 4; b++) begin
      mem.write8(a + b, v[8*b+:8]);
      wrote(a + b, v[8*b+:8]);
    end
    if (!n_inc.exists(a)) n_inc[a] = 0;
    n_inc[a]++;
    n_total++;
  endfunction

endclass : ib_axi_mem_peer
