// ib_axi_mem: sparse byte memory behind the AXI memory-model slaves. Bytes never written read
// as a fixed function of their address, so that read data is reproducible. The read and write
// functions are also the tests' backdoor into the memory.
class ib_axi_mem;

  local bit [7:0] m[bit [31:0]];

  function bit [7:0] read8(bit [31:0] addr);
    if (m.exists(addr)) return m[addr];
    return addr[7:0] ^ addr[15:8] ^ 8'h5a;
  endfunction

  // True when the byte was written (by a write burst or the backdoor).
  function bit written(bit [31:0] addr);
    return m.exists(addr);
  endfunction

  function void write8(bit [31:0] addr, bit [7:0] data);
    m[addr] = data;
  endfunction

  function bit [31:0] read32(bit [31:0] addr);
    return {read8(addr + 3), read8(addr + 2), read8(addr + 1), read8(addr)};
  endfunction

  function void write32(bit [31:0] addr, bit [31:0] data);
    for (int i = 0; i < 4; i++) write8(addr + i, data[8*i+:8]);
  endfunction

  function void clear();
    m.delete();
  endfunction

endclass : ib_axi_mem
