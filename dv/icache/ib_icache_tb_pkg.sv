// ib_icache_tb_pkg: classes of the I-cache unit testbench (tb_icache).
package ib_icache_tb_pkg;
  import ib_common_tb_pkg::*;

  `include "ib_ic_mem_model.svh"
  `include "ib_ic_pmp_map.svh"
  `include "ib_ic_blk_err.svh"
  `include "ib_ic_ev_exp.svh"
  `include "ib_ic_req.svh"
  `include "ib_ic_axi_txn.svh"
  `include "ib_ic_axi_slave.svh"
  `include "ib_ic_fetch_checker.svh"
  `include "ib_ic_event_checker.svh"
  `include "ib_ic_fill_monitor.svh"
  `include "ib_ic_fetcher.svh"
  `include "ib_ic_env.svh"

endpackage : ib_icache_tb_pkg
