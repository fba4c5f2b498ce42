// ib_axi_burst: one AXI4 burst of the TCM testbench's AXI master, with the beat addresses and
// byte lanes computed from the AXI4 specification's burst equations (aligned address, wrap
// boundary, lower and upper byte lanes for narrow and unaligned transfers), and the response
// the TCM contract expects from its address decode.
class ib_axi_burst;

  bit write;
  bit [3:0] id;
  bit [31:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [63:0] data[$];  // write data per beat
  bit [7:0] strb[$];  // write strobes per beat
  // Derived
  int unsigned bus_bytes;
  bit [31:0] beat_addr[$];
  int unsigned lane_lo[$];
  int unsigned lane_hi[$];
  bit [1:0] decode_resp;  // OKAY: the burst accesses a TCM; SLVERR or DECERR: it does not
  int tcm;  // 0: ITCM, 1: DTCM, -1: none
  // Read bookkeeping
  int unsigned beats_done;
  int unsigned epoch_at_start[bit [31:0]];  // byte address -> write epoch at AR handshake
  time issued_at;
  bit aw_done;  // write: AW accepted

  // Beat addresses and lanes of the AXI4 specification's burst equations.
  function void compute(int unsigned bus);
    int unsigned        nb;
    int unsigned        bl;
    bit          [31:0] aligned;
    bit          [31:0] wrap_bound;
    bus_bytes  = bus;
    nb         = 1 << size;
    bl         = len + 1;
    aligned    = (addr / nb) * nb;
    wrap_bound = (addr / (nb * bl)) * (nb * bl);
    beat_addr.delete();
    lane_lo.delete();
    lane_hi.delete();
    for (int unsigned n = 1; n <= bl; n++) begin
      bit [31:0] a;
      if (burst == ib_pkg::AXI_BURST_FIXED || n == 1) begin
        a = addr;
      end else if (burst == ib_pkg::AXI_BURST_WRAP) begin
        a = wrap_bound + ((aligned - wrap_bound + (n - 1) * nb) % (nb * bl));
      end else begin
        a = aligned + (n - 1) * nb;
      end
      beat_addr.push_back(a);
      if (burst == ib_pkg::AXI_BURST_FIXED || n == 1) begin
        lane_lo.push_back(addr - (addr / bus) * bus);
        lane_hi.push_back(aligned + (nb - 1) - (addr / bus) * bus);
      end else begin
        lane_lo.push_back(a - (a / bus) * bus);
        lane_hi.push_back(a - (a / bus) * bus + nb - 1);
      end
    end
  endfunction

  // Byte-lane mask of beat k on the data bus.
  function bit [7:0] lanes(int unsigned k);
    bit [7:0] m;
    m = '0;
    for (int unsigned i = lane_lo[k]; i <= lane_hi[k]; i++) m[i] = 1'b1;
    return m;
  endfunction

  // Response the TCM contract gives from the decode of the burst.
  function void decode(bit [31:0] itcm_base, int unsigned itcm_size, bit [31:0] dtcm_base,
                       int unsigned dtcm_size);
    bit          [31:0] tcm_base;
    int unsigned        tcm_size;
    longint             last_aligned;
    tcm = -1;
    if (addr >= itcm_base && addr - itcm_base < itcm_size) begin
      tcm      = 0;
      tcm_base = itcm_base;
      tcm_size = itcm_size;
    end else if (addr >= dtcm_base && addr - dtcm_base < dtcm_size) begin
      tcm      = 1;
      tcm_base = dtcm_base;
      tcm_size = dtcm_size;
    end
    decode_resp = ib_pkg::AXI_RESP_OKAY;
    if (tcm < 0) begin
      decode_resp = ib_pkg::AXI_RESP_DECERR;
    end else begin
      last_aligned = longint'(addr & ~((32'd1 << size) - 1)) + longint'(len) * (1 << size);
      if (burst == ib_pkg::AXI_BURST_INCR && last_aligned >= longint'(tcm_base) + tcm_size) begin
        decode_resp = ib_pkg::AXI_RESP_DECERR;
      end else if ((1 << size) > bus_bytes || burst == 2'b11
                   || (burst == ib_pkg::AXI_BURST_WRAP
                       && !(len == 1 || len == 3 || len == 7 || len == 15))
                   || (burst == ib_pkg::AXI_BURST_WRAP && (addr % (1 << size)) != 0)) begin
        decode_resp = ib_pkg::AXI_RESP_SLVERR;
      end
    end
    if (decode_resp != ib_pkg::AXI_RESP_OKAY) tcm = -1;
  endfunction

  function string describe();
    return $sformatf(
        "%s id %0d addr %h len %0d size %0d burst %0d",
        write ? "write" : "read",
        id,
        addr,
        len,
        size,
        burst
    );
  endfunction

endclass : ib_axi_burst
