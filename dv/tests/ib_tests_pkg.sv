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
  `include "ib_test_irq_lat.sv"
  `include "ib_test_rand_sys.sv"
  `include "ib_test_ecc.sv"
  `include "ib_test_scrub.sv"
  `include "ib_dbg_ops.sv"
  `include "ib_test_dbg_regs.sv"
  `include "ib_test_dbg_halt.sv"
  `include "ib_test_dbg_step.sv"
  `include "ib_test_dbg_ebreak.sv"
  `include "ib_test_select.sv"

endpackage : ib_tests_pkg
