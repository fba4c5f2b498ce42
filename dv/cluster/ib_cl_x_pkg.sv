// ib_cl_x_pkg: the extended test of the two-core cluster bench (tb_cluster) and its checkers:
// the bench's counts of AXI and snoop events, the cluster page model (registers, timer, software
// interrupts, counters), the external interrupt pulses, the halt-group and abstract-write
// sequences over the debug APB port, the measurement monitor of the cluster targets and the bus
// error checker; the two-core IPC test and the reset under traffic. Written from the cluster
// chapter, the L2 chapter, the interrupt chapter, the coherent interface chapter and the debug
// chapter.
package ib_cl_x_pkg;

  import ib_cl_pkg::*;

  `include "ib_cl_axi_cnt.svh"
  `include "ib_cl_page_chk.svh"
  `include "ib_cl_pin_stim.svh"
  `include "ib_cl_dbg_seq.svh"
  `include "ib_cl_dbg_abs.svh"
  `include "ib_cl_dbg_absmod.svh"
  `include "ib_cl_perf_mon.svh"
  `include "ib_cl_err_chk.svh"
  `include "ib_cl_xtest.svh"
  `include "ib_cl_ipc_test.svh"
  `include "ib_cl_rst_test.svh"

endpackage : ib_cl_x_pkg
