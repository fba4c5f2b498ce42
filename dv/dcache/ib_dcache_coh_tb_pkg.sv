// ib_dcache_coh_tb_pkg: classes of the coherent D-cache bench (tb_dcache_coh): the L2 side
// (memory, directory, request checks), the snoop agent, the reference with the store history of
// each byte, and the test. The core-side agents, the reference memory and the event checker come
// from ib_dcache_tb_pkg. Configuration: ib_pkg::IbCfgDefault (IB_CFG_CHANNEL selects channel).
package ib_dcache_coh_tb_pkg;
  import ib_pkg::*;
  import ib_dcache_pkg::*;
  import ib_common_tb_pkg::*;
  import ib_dcache_tb_pkg::*;

  `include "ib_dcc_cfg.svh"
  `include "ib_dcc_ref.svh"
  `include "ib_dcc_req.svh"
  `include "ib_dcc_line.svh"
  `include "ib_dcc_snp.svh"
  `include "ib_dcc_l2_agent.svh"
  `include "ib_dcc_snp_agent.svh"
  `include "ib_dcc_test.svh"

endpackage : ib_dcache_coh_tb_pkg
