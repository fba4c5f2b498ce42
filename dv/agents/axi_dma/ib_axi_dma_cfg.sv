// ib_axi_dma_cfg: knobs of the DMA master on the AXI slave port of ib_top. zero_wait gives the
// full-speed mode (valid as soon as a burst is queued, no gaps, ready always high) used for
// throughput measurement; otherwise random gaps and backpressure.
class ib_axi_dma_cfg;

  bit          zero_wait     = 1'b0;
  int unsigned valid_gap_pct = 20;  // idle cycle before presenting an address or a W beat
  int unsigned bready_pct    = 70;
  int unsigned rready_pct    = 70;
  int unsigned max_writes    = 8;  // outstanding write bursts
  int unsigned max_reads     = 8;

  function void set_zero_wait();
    zero_wait     = 1'b1;
    valid_gap_pct = 0;
    bready_pct    = 100;
    rready_pct    = 100;
  endfunction

endclass : ib_axi_dma_cfg
