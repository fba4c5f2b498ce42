// The L2 as a top of its own (make lint, make elab): the packages, the common cells and
// rtl/l2.f. Paths are relative to the repository root.
+incdir+rtl/pkg
rtl/pkg/ib_isa_pkg.sv
rtl/pkg/ib_pkg.sv
rtl/pkg/ib_coh_pkg.sv
-f rtl/common.f
-f rtl/l2.f
