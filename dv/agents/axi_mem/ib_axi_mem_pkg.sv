// ib_axi_mem_pkg: AXI4 memory-model slave agent (instruction and data masters of ib_top).
package ib_axi_mem_pkg;

  import ib_axi_pkg::*;

  `include "ib_axi_mem_cfg.sv"
  `include "ib_axi_mem.sv"
  `include "ib_axi_mem_peer.sv"
  `include "ib_axi_mem_driver.sv"
  `include "ib_axi_mem_agent.sv"

endpackage : ib_axi_mem_pkg
