// ib_cl_pkg: classes of the two-core cluster bench (tb_cluster): the program image, the
// coherence checker with its per-byte order, the per-core retirement checker on its own
// reference-model instance, and the test. Written from the architecture's two-core cluster
// section, the coherent L1 interface chapter, the L2 chapter and the cluster chapter.
package ib_cl_pkg;

  `include "ib_mem_image.sv"
  `include "ib_cl_coh_loc.svh"
  `include "ib_cl_coh_checker.svh"
  `include "ib_cl_core_chk.svh"
  `include "ib_cl_test.svh"

endpackage : ib_cl_pkg
