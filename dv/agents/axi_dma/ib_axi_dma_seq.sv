// ib_axi_dma_seq: random DMA bursts for the AXI slave port: INCR, WRAP and FIXED, full-width or
// narrow beats, random lengths within one 4 KiB page and within a target window, random data
// and full or random strobes (within each beat's lanes). Uses $urandom (fast under Verilator).
class ib_axi_dma_seq;

  int unsigned       bus_bytes   = 8;
  int unsigned       fixed_pct   = 15;
  int unsigned       wrap_pct    = 25;  // the rest is INCR
  int unsigned       narrow_pct  = 25;  // beats narrower than the bus
  int unsigned       partial_pct = 30;  // random strobes (else full lanes)
  int unsigned       max_len     = 32;  // beats
  bit          [3:0] id_mask     = 4'hf;

  local function int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // A random burst inside [base, base + size) (size a power of two, at least 4 KiB or the whole
  // window aligned to its size).
  function ib_axi_txn rand_burst(bit is_write, bit [31:0] base, bit [31:0] size);
    ib_axi_txn          t = new();
    int unsigned        bus_log2 = $clog2(bus_bytes);
    int unsigned        kind = $urandom % 100;
    int unsigned        nbytes;
    bit          [31:0] page_lo;
    bit          [31:0] room;
    t.is_write = is_write;
    t.id       = 4'($urandom) & id_mask;
    t.size     = 3'(($urandom % 100 < narrow_pct) ? ($urandom % (bus_log2 + 1)) : bus_log2);
    nbytes     = 1 << t.size;
    if (kind < fixed_pct) begin
      t.burst = ib_pkg::AXI_BURST_FIXED;
      t.len   = 8'(urange(0, (max_len < 16 ? max_len : 16) - 1));
      t.addr  = base + (($urandom % size) & ~(32'(nbytes) - 1));
    end else if (kind < fixed_pct + wrap_pct) begin
      int unsigned wl[4] = '{2, 4, 8, 16};
      t.burst = ib_pkg::AXI_BURST_WRAP;
      t.len   = 8'(wl[$urandom%4] - 1);
      t.addr  = base + (($urandom % size) & ~(32'(nbytes) - 1));
    end else begin
      t.burst = ib_pkg::AXI_BURST_INCR;
      t.addr  = base + ($urandom % size);
      if ($urandom % 2 == 0) t.addr = t.addr & ~(32'(nbytes) - 1);
      // Room to the end of the 4 KiB page and of the window.
      page_lo = t.addr & ~(32'(nbytes) - 1);
      room    = ((page_lo | 32'hfff) - page_lo + 1) / nbytes;
      if ((base + size - page_lo) / nbytes < room) room = (base + size - page_lo) / nbytes;
      if (room == 0) room = 1;
      t.len = 8'(urange(0, ((room < max_len) ? room : max_len) - 1));
    end
    fill(t);
    return t;
  endfunction

  // Data and strobes of a write burst.
  function void fill(ib_axi_txn t);
    t.data.delete();
    t.strb.delete();
    if (!t.is_write) return;
    for (int unsigned i = 0; i < t.beats(); i++) begin
      bit [7:0] lanes = t.beat_lanes(i, bus_bytes);
      bit [7:0] s = lanes;
      if ($urandom % 100 < partial_pct) s = lanes & 8'($urandom);
      t.data.push_back({$urandom, $urandom});
      t.strb.push_back(s);
    end
  endfunction

  // A full-strobe INCR write of len + 1 full-width beats at addr (throughput).
  function ib_axi_txn full_write(bit [31:0] addr, int unsigned beats, bit [3:0] id);
    ib_axi_txn t = new();
    t.is_write = 1'b1;
    t.id       = id;
    t.addr     = addr;
    t.len      = 8'(beats - 1);
    t.size     = 3'($clog2(bus_bytes));
    t.burst    = ib_pkg::AXI_BURST_INCR;
    for (int unsigned i = 0; i < beats; i++) begin
      t.data.push_back({$urandom, $urandom});
      t.strb.push_back(8'((1 << bus_bytes) - 1));
    end
    return t;
  endfunction

  // An INCR burst of full-width beats with given data words (program loading); data[i] holds
  // the bus_bytes bytes of beat i.
  function ib_axi_txn write_words(bit [31:0] addr, bit [63:0] data[$], bit [3:0] id);
    ib_axi_txn t = new();
    t.is_write = 1'b1;
    t.id       = id;
    t.addr     = addr;
    t.len      = 8'(data.size() - 1);
    t.size     = 3'($clog2(bus_bytes));
    t.burst    = ib_pkg::AXI_BURST_INCR;
    foreach (data[i]) begin
      t.data.push_back(data[i]);
      t.strb.push_back(8'((1 << bus_bytes) - 1));
    end
    return t;
  endfunction

  // An exclusive INCR burst (AxLOCK) of id at addr, 2**size bytes per beat, len + 1 beats; a
  // write gets random data with the beats' full lanes.
  function ib_axi_dma_txn excl_burst(bit is_write, bit [3:0] id, bit [31:0] addr, bit [2:0] size,
                                     bit [7:0] len);
    ib_axi_dma_txn t = new();
    t.is_write = is_write;
    t.lock     = 1'b1;
    t.id       = id;
    t.addr     = addr;
    t.size     = size;
    t.len      = len;
    t.burst    = ib_pkg::AXI_BURST_INCR;
    if (is_write) begin
      for (int unsigned i = 0; i < t.beats(); i++) begin
        t.data.push_back({$urandom, $urandom});
        t.strb.push_back(t.beat_lanes(i, bus_bytes));
      end
    end
    return t;
  endfunction

  // A random exclusive read inside the aligned 128-byte window at base: by the AMBA AXI4 rules
  // (1 to 16 beats, a power of two; at most 128 bytes; aligned to the total) except, with
  // viol_pct percent, one rule broken (a beat count that is not a power of two, more than 16
  // beats, or a start not aligned to the total).
  function ib_axi_dma_txn rand_excl_read(bit [3:0] id, bit [31:0] base, int unsigned viol_pct);
    int unsigned        lens                           [5] = '{0, 1, 3, 7, 15};
    int unsigned        bl = $clog2(bus_bytes);
    bit          [ 2:0] size = 3'($urandom % (bl + 1));
    bit          [ 7:0] len = 8'(lens[$urandom%5]);
    int unsigned        total;
    bit          [31:0] addr;
    while (((32'(len) + 1) << size) > 128) len = 8'(((32'(len) + 1) >> 1) - 1);
    total = (32'(len) + 1) << size;
    addr  = base + (($urandom % 128) & ~(total - 1));
    if ($urandom % 100 < viol_pct) begin
      case ($urandom % 3)
        0:       if (len > 1) len = len - 1;  // 3, 7 or 15 beats minus one: not a power of two
        1: begin
          size = 3'(0);
          len  = 8'(16 + $urandom % 8);  // 17 to 24 single bytes
          addr = base + 32;
        end
        default: if (total > 1) addr = addr + (32'(1) << size);  // not aligned to the total
      endcase
      if (addr + ((32'(len) + 1) << size) > base + 128) addr = base;
    end
    return excl_burst(1'b0, id, addr, size, len);
  endfunction

endclass : ib_axi_dma_seq
