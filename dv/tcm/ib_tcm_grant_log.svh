// ib_tcm_grant_log: the accesses granted to the AXI slave by both TCMs, in grant order, split by
// direction (the AXI slave's read and write paths are each in order).
class ib_tcm_grant_log;
  ib_tcm_grant        rd       [$];
  ib_tcm_grant        wr       [$];
  // AXI write granted in this cycle: dma_wr_valid_o expected in the next one.
  bit                 dma_exp;
  bit          [31:0] dma_addr;

  function void clear();
    rd.delete();
    wr.delete();
    dma_exp = 1'b0;
  endfunction
endclass : ib_tcm_grant_log
