// ib_axi_mem: sparse byte memory behind the AXI memory-model slaves. Bytes never written read
// as a fixed function of their address, so that read data is reproducible. The read and write
// functions are also the tests' backdoor into the memory (a backdoor write is a write by another
// master). It holds the exclusive access monitors of the slaves in front of it (AMBA AXI4,
// "Exclusive accesses": one monitor per ID, recording the address range of the exclusive read
// and its size and length); every byte written, by any slave port or the backdoor, clears the
// monitors whose range holds it.
class ib_axi_mem;

  typedef struct {
    bit        valid;
    bit [31:0] addr;   // start address of the exclusive read
    bit [31:0] lo;     // bytes [lo, hi] monitored
    bit [31:0] hi;
    bit [2:0]  size;
    bit [7:0]  len;
  } excl_mon_t;

  local bit [7:0] m[bit [31:0]];
  local excl_mon_t mon[16];
  int unsigned n_excl_cleared;  // monitors cleared by a write

  // An exclusive read of id over [lo, hi] sets its ID's monitor.
  function void excl_set(bit [3:0] id, bit [31:0] addr, bit [31:0] lo, bit [31:0] hi,
                         bit [2:0] size, bit [7:0] len);
    mon[id] = '{1'b1, addr, lo, hi, size, len};
  endfunction

  // The monitor of id holds an exclusive read with this address, size and length.
  function bit excl_holds(bit [3:0] id, bit [31:0] addr, bit [2:0] size, bit [7:0] len);
    return mon[id].valid && mon[id].addr == addr && mon[id].size == size && mon[id].len == len;
  endfunction

  function void excl_clear(bit [3:0] id);
    mon[id].valid = 1'b0;
  endfunction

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
    foreach (mon[i]) begin
      if (mon[i].valid && addr >= mon[i].lo && addr <= mon[i].hi) begin
        mon[i].valid = 1'b0;
        n_excl_cleared++;
      end
    end
  endfunction

  function bit [31:0] read32(bit [31:0] addr);
    return {read8(addr + 3), read8(addr + 2), read8(addr + 1), read8(addr)};
  endfunction

  function void write32(bit [31:0] addr, bit [31:0] data);
    for (int i = 0; i < 4; i++) write8(addr + i, data[8*i+:8]);
  endfunction

  function void clear();
    m.delete();
    foreach (mon[i]) mon[i].valid = 1'b0;
  endfunction

endclass : ib_axi_mem
