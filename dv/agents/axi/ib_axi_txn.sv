// ib_axi_txn: one AXI4 burst (read or write) as seen by the agents, the monitors and the
// scoreboards: address channel fields, per-beat data, strobes and responses, and the cycle
// stamps of its address handshake and completion. Beat addresses and byte lanes follow the
// AXI4 specification (FIXED, INCR, WRAP).
class ib_axi_txn;

  bit is_write;
  bit [3:0] id;
  bit [31:0] addr;
  bit [7:0] len;  // beats - 1
  bit [2:0] size;  // log2 bytes per beat
  bit [1:0] burst;
  bit [63:0] data[$];  // per beat, bus-aligned
  bit [7:0] strb[$];  // per beat (writes)
  bit [1:0] resp[$];  // per beat (reads), one entry (writes)
  longint unsigned t_addr;  // cycle of the address handshake
  longint unsigned t_done;  // cycle of the last beat or the write response

  function int unsigned beats();
    return 32'(len) + 1;
  endfunction

  function int unsigned bytes_per_beat();
    return 1 << size;
  endfunction

  // Address of beat i.
  function bit [31:0] beat_addr(int unsigned i);
    bit [31:0] nbytes = 32'(bytes_per_beat());
    bit [31:0] aligned = addr & ~(nbytes - 1);
    bit [31:0] wrap_size = nbytes * 32'(beats());
    bit [31:0] lower;
    case (burst)
      ib_pkg::AXI_BURST_FIXED: return addr;
      ib_pkg::AXI_BURST_WRAP: begin
        lower = addr & ~(wrap_size - 1);
        return lower + ((aligned - lower + i * nbytes) & (wrap_size - 1));
      end
      default:                 return (i == 0) ? addr : aligned + i * nbytes;
    endcase
  endfunction

  // Byte lanes of beat i on a bus of bus_bytes bytes (the first beat of an unaligned INCR or
  // FIXED burst starts at the address, not at the aligned address).
  function bit [7:0] beat_lanes(int unsigned i, int unsigned bus_bytes);
    bit          [31:0] a = beat_addr(i);
    int unsigned        nbytes = bytes_per_beat();
    int unsigned        first = a % bus_bytes;
    int unsigned        last = ((a & ~(32'(nbytes) - 1)) % bus_bytes) + nbytes - 1;
    bit          [ 7:0] lanes = '0;
    for (int unsigned b = first; b <= last && b < bus_bytes; b++) begin
      lanes[b] = 1'b1;
    end
    return lanes;
  endfunction

  // Lowest and highest byte address the burst can touch.
  function void byte_range(int unsigned bus_bytes, output bit [31:0] lo, output bit [31:0] hi);
    lo = '1;
    hi = '0;
    for (int unsigned i = 0; i < beats(); i++) begin
      bit [31:0] a = beat_addr(i) & ~(32'(bytes_per_beat()) - 1);
      if (a < lo) lo = a;
      if (a + bytes_per_beat() - 1 > hi) hi = a + bytes_per_beat() - 1;
    end
  endfunction

  function string sprint();
    return $sformatf(
        "%s id %0d addr %h len %0d size %0d burst %0d",
        is_write ? "WR" : "RD",
        id,
        addr,
        len,
        size,
        burst
    );
  endfunction

endclass : ib_axi_txn
