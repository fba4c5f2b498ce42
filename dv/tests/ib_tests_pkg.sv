// ib_tests_pkg: the top-level tests of ib_top, one per file, and the selector that creates one by name.
package ib_tests_pkg;

  import ib_env_pkg::*;

  `include "ib_test_base.sv"
  `include "ib_test_idle.sv"
  `include "ib_test_prog.sv"
  `include "ib_test_rand.sv"
  `include "ib_test_reset_traffic.sv"
  `include "ib_test_dma_tput.sv"
  `include "ib_test_dma_wait.sv"
  `include "ib_test_axi_load.sv"
  `include "ib_test_branch_perf.sv"
  `include "ib_test_ftl_ipc.sv"
  `include "ib_test_pipe_perf.sv"
  `include "ib_test_periph_timeout.sv"
  `include "ib_test_lr_sc_dma.sv"
  `include "ib_test_dc_rand.sv"
  `include "ib_test_dc_base.sv"
  `include "ib_test_dc_maint.sv"
  `include "ib_test_dc_evict.sv"
  `include "ib_test_dc_resv.sv"
  `include "ib_test_dc_perf.sv"
  `include "ib_test_dc_ftl_ipc.sv"
  `include "ib_test_dc_err.sv"
  `include "ib_test_dc_reset.sv"
  `include "ib_test_dc_envcfg.sv"
  `include "ib_test_dc_ecc.sv"
  `include "ib_test_select.sv"

endpackage : ib_tests_pkg
