// FP unit (RV32F). Paths are relative to the repository root (read with -f from there). Needs
// the packages (rtl/pkg) and the common cells (common.f, for ib_lzc) before it. The unit is
// built only in configurations with HasFpu (ib_core_fp instantiates it); the package is read in
// every configuration (the decoder uses its encodings), so top.f reads this list before the core.
rtl/fpu/ib_fpu_pkg.sv
rtl/fpu/ib_fpu_fma_unpack.sv
rtl/fpu/ib_fpu_fma_mul.sv
rtl/fpu/ib_fpu_fma_add.sv
rtl/fpu/ib_fpu_fma_norm.sv
rtl/fpu/ib_fpu_fma_round.sv
rtl/fpu/ib_fpu_fma.sv
rtl/fpu/ib_fpu_divsqrt.sv
rtl/fpu/ib_fpu_misc.sv
rtl/fpu/ib_fpu_cq.sv
rtl/fpu/ib_fpu.sv
rtl/fpu/ib_fpu_regfile.sv
