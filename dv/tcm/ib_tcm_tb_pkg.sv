// ib_tcm_tb_pkg: classes of the TCM controller and AXI slave testbench (tb_tcm).
package ib_tcm_tb_pkg;
  import ib_common_tb_pkg::*;

  `include "ib_tcm_backdoor.svh"
  `include "ib_tcm_mem_model.svh"
  `include "ib_tcm_grant.svh"
  `include "ib_tcm_grant_log.svh"
  `include "ib_tcm_ref.svh"
  `include "ib_tcm_requester.svh"
  `include "ib_axi_burst.svh"
  `include "ib_axi_mem_model.svh"
  `include "ib_axi_master.svh"

endpackage : ib_tcm_tb_pkg
