// ib_axi_pkg: AXI4 transaction shared by the AXI agents (memory-model slaves, DMA master) and
// the scoreboards.
package ib_axi_pkg;

  typedef virtual ib_axi_if ib_axi_vif;

  `include "ib_axi_txn.sv"
  `include "ib_axi_monitor.sv"

endpackage : ib_axi_pkg
