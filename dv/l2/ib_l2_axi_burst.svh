// ib_l2_axi_burst: one AXI burst at the memory slave: its address channel, the cycle from which
// it may be answered, its beat count so far and whether it is answered with SLVERR.
class ib_l2_axi_burst;
  int unsigned id;
  logic [31:0] addr;
  int unsigned len;
  int unsigned size;
  logic [1:0] burst;
  longint unsigned due;
  int unsigned beat;
  bit err;
  bit lock;  // exclusive access (AxLOCK)
  logic [1:0] resp;  // B: the response decided at the commit of the write
  logic [63:0] wdata[$];  // write: the W beats
  logic [7:0] wstrb[$];

  // Address of beat k (INCR or WRAP, AXI4).
  function logic [31:0] beat_addr(int unsigned k);
    int unsigned        nb = 1 << size;
    logic        [31:0] start = addr & ~32'(nb - 1);
    if (burst == 2'b10) begin
      int unsigned        span = (len + 1) * nb;
      logic        [31:0] base = start & ~32'(span - 1);
      return base + ((start - base + k * nb) % span);
    end
    return start + k * nb;
  endfunction
endclass
