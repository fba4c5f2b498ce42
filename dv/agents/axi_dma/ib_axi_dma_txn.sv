// ib_axi_dma_txn: a DMA burst with the AXI4 lock attribute: lock set makes it an exclusive
// access (AxLOCK). The driver presents AWLOCK / ARLOCK from it; a plain ib_axi_txn is a normal
// access.
class ib_axi_dma_txn extends ib_axi_txn;

  bit lock;  // exclusive access

endclass : ib_axi_dma_txn
