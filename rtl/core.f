// Core pipeline file list (ib_core): CSR file (first: fetch and load-store use its PMP package),
// fetch, decode and issue, execution units, load-store unit and the pipeline backbone, in
// dependency order. Paths are relative to the repository root (read with -f from there). Needs
// +incdir+rtl/pkg, the packages (rtl/pkg) and the common cells (common.f) before it, as top.f
// gives them.
-f rtl/csr.f
-f rtl/fetch.f
-f rtl/decode.f
-f rtl/exec.f
-f rtl/lsu.f
rtl/core/ib_core_pkg.sv
rtl/core/ib_fwd_mux.sv
rtl/core/ib_branch_unit.sv
rtl/core/ib_ex_stage.sv
rtl/core/ib_me_stage.sv
rtl/core/ib_wfi.sv
rtl/core/ib_core_fp.sv
rtl/core/ib_commit.sv
rtl/core/ib_core_wb.sv
rtl/core/ib_core_fe.sv
rtl/core/ib_core_be.sv
rtl/core/ib_core.sv
