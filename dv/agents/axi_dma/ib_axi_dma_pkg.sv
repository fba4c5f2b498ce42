// ib_axi_dma_pkg: DMA master agent for the AXI slave port of ib_top.
package ib_axi_dma_pkg;

  import ib_axi_pkg::*;

  `include "ib_axi_dma_txn.sv"
  `include "ib_axi_dma_cfg.sv"
  `include "ib_axi_dma_seq.sv"
  `include "ib_axi_dma_driver.sv"
  `include "ib_axi_dma_agent.sv"

endpackage : ib_axi_dma_pkg
