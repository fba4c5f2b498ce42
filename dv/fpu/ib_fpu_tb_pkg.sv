// ib_fpu_tb_pkg: classes of the FP unit bench (tb_fpu): one operation, the operand generator,
// the coverage, the scoreboard with its commit and flush model, and the driver.
package ib_fpu_tb_pkg;
  import ib_fpu_pkg::*;
  import ib_ref_fp_dpi_pkg::*;

  `include "ib_fpu_op.svh"
  `include "ib_fpu_opgen.svh"
  `include "ib_fpu_cov.svh"
  `include "ib_fpu_sb.svh"
  `include "ib_fpu_driver.svh"

endpackage : ib_fpu_tb_pkg
