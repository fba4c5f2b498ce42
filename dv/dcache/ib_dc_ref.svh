// ib_dc_ref: reference memory of the D-cache bench: the value of every byte of AXI memory (and
// of the device space) as the program sees it, from the sequence of accepted stores, AMOs and
// SCs. A read may return the word as it was at its grant or after any store to it accepted
// before its answer (the specification's stale-read case, which the LSU resolves): every open
// read collects those values.
class ib_dc_ref;
  byte unsigned mem[int unsigned];
  ib_dc_rd_txn  open                                                          [$];
  bit           touched[int unsigned];  // line addresses written by the bench

  function automatic byte unsigned rd_byte(logic [31:0] a);
    if (mem.exists(a)) return mem[a];
    return mem_init(a);
  endfunction

  function automatic logic [31:0] word(logic [31:0] a);
    logic [31:0] w;
    for (int i = 0; i < 4; i++) w[8*i+:8] = rd_byte({a[31:2], 2'b00} + i);
    return w;
  endfunction

  // A write of the bytes be of the 32-bit word at a (virtual: the coherent bench records history).
  virtual function automatic void write_word(logic [31:0] a, logic [3:0] be, logic [31:0] wdata);
    logic [31:0] wa;
    wa = {a[31:2], 2'b00};
    if (be == '0) return;
    for (int i = 0; i < 4; i++) if (be[i]) mem[wa+i] = wdata[8*i+:8];
    touched[line_of(wa)] = 1'b1;
    foreach (open[k]) if ({open[k].addr[31:2], 2'b00} == wa) open[k].allowed.push_back(word(wa));
  endfunction

  // A drained store: 64-bit word address, byte enables and data.
  function automatic void write64(logic [31:0] a, logic [7:0] be, logic [63:0] wdata);
    write_word({a[31:3], 3'b000}, be[3:0], wdata[31:0]);
    write_word({a[31:3], 3'b100}, be[7:4], wdata[63:32]);
  endfunction

  function automatic void open_read(ib_dc_rd_txn t);
    t.allowed.push_back(word(t.addr));
    open.push_back(t);
  endfunction

  function automatic void close_read(ib_dc_rd_txn t);
    foreach (open[k]) begin
      if (open[k] == t) begin
        open.delete(k);
        return;
      end
    end
  endfunction

  // After a reset the cache holds nothing: the program's memory is the bus memory.
  virtual function automatic void load(const ref byte unsigned bus[int unsigned]);
    mem = bus;
    open.delete();
  endfunction
endclass : ib_dc_ref
