// ib_dc_axi_txn: one AXI transaction as the bench's memory slave holds it: the address
// channel's fields, the beats (read data captured at the AR handshake, write data and strobes
// as received), the response of each beat and the cycles of its life.
class ib_dc_axi_txn;
  bit                     is_write;
  logic            [ 3:0] id;
  logic            [31:0] addr;
  logic            [ 7:0] len;
  logic            [ 2:0] size;
  logic            [ 1:0] burst;
  logic            [ 3:0] cache;
  logic            [63:0] data                                                     [$];
  logic            [ 7:0] strb                                                     [$];
  logic            [ 1:0] resp                                                     [$];
  int unsigned            beat;  // beats sent (read) or received (write)
  bit                     late;  // answered after the data master's timeout
  bit                     failed;  // some beat or the B answered an error, or late
  longint unsigned        start_cycle;  // address handshake
  longint unsigned        ready_cycle;  // first response allowed
  longint unsigned        end_cycle;  // last response handshake

  // Byte address of beat k (INCR or WRAP).
  function automatic logic [31:0] beat_addr(int unsigned k);
    int unsigned        bytes;
    logic        [31:0] a;
    logic        [31:0] wrap;
    bytes = 1 << size;
    a     = (addr & ~(bytes - 1)) + k * bytes;
    if (burst == 2'b10) begin
      wrap = (len + 1) * bytes;
      a    = (addr & ~(wrap - 1)) | (((addr & (wrap - 1)) + k * bytes) & (wrap - 1));
    end
    return a;
  endfunction

  // Does beat k carry a byte of the 32-bit word at a?
  function automatic bit covers(int unsigned k, logic [31:0] a);
    logic [31:0] b;
    logic [31:0] w;
    b = beat_addr(k);
    w = {a[31:2], 2'b00};
    return w < b + (1 << size) && b < w + 4;
  endfunction
endclass : ib_dc_axi_txn
