// The FP unit as a top of its own (make lint, make elab, unit synthesis): the packages, the
// common cells it uses and rtl/fpu.f. Paths are relative to the repository root.
+incdir+rtl/pkg
rtl/pkg/ib_isa_pkg.sv
rtl/pkg/ib_pkg.sv
rtl/common/ib_lzc.sv
-f rtl/fpu.f
