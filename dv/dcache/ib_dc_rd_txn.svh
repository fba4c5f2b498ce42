// ib_dc_rd_txn: one granted read of the read port: address, grant cycle, the values the
// reference allows (the word at the grant and after every store to it before the answer) and
// what the bench did to its uop (flushed, PMP-denied, oldest from a cycle on).
class ib_dc_rd_txn;
  logic            [31:0] addr;
  longint unsigned        gnt_cycle;
  longint unsigned        kill_cycle;  // the uop is no longer live from this cycle (if killed)
  longint unsigned        oldest_cycle;  // the uop is the oldest from this cycle
  bit                     kill;
  bit                     killed;  // rd_live was driven low while this read was the next answer
  bit                     deny;
  bit                     uncached;  // granted while dc_en was 0
  bit                     forced;  // a directed read (LR), never withdrawn before its grant
  bit                     lock;  // an LR (lock set on the read port)
  logic            [31:0] allowed                                                               [$];
endclass : ib_dc_rd_txn
