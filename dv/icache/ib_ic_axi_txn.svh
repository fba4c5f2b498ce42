// ib_ic_axi_txn: one read transaction held by the AXI slave model: the AR fields, the beats'
// data (read from the memory image at the AR handshake), the response of each beat, the beat to
// send next, the cycle from which it may be sent, and whether it is stalled past the timeout.
class ib_ic_axi_txn;
  bit              [ 3:0] id;
  bit              [31:0] addr;
  bit              [ 7:0] len;
  bit              [ 2:0] size;
  bit              [ 1:0] burst;
  bit              [ 3:0] cache;
  bit              [ 2:0] prot;
  bit              [31:0] beat_addr                                                       [$];
  bit              [63:0] data                                                            [$];
  bit              [ 1:0] resp                                                            [$];
  int unsigned            next;  // next beat to send
  longint unsigned        ready_at;  // first cycle the next beat may be sent
  bit                     stalled;  // the transaction times out; its later beats are late
  int unsigned            stall_beat;  // first beat sent late
endclass : ib_ic_axi_txn
