// ib_ref_fp_dpi_pkg: DPI-C import of the RV32F arithmetic of the reference model (dv/model,
// ib_ref_fp.cpp). op and rm use the FP unit's encodings (ib_fpu_pkg::ib_fpu_op_e, ib_fpu_rm_e);
// a, b and c are the request's operands. Returns the result; flags gets {NV, DZ, OF, UF, NX} and
// dst_int 1 for an integer destination.
package ib_ref_fp_dpi_pkg;

  import "DPI-C" function int unsigned ib_ref_fp_exec(
    input  int unsigned op,
    input  int unsigned rm,
    input  int unsigned a,
    input  int unsigned b,
    input  int unsigned c,
    output int unsigned flags,
    output int unsigned dst_int
  );

  // 1 when the result of the last ib_ref_fp_exec was rounded from a tie (coverage only).
  import "DPI-C" function int unsigned ib_ref_fp_last_tie();

endpackage : ib_ref_fp_dpi_pkg
