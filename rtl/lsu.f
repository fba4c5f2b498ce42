// Load-store unit (ib_lsu and its sub-modules); needs rtl/pkg and ib_dcache_pkg first.
// Paths are relative to the repository root (read with -f from there).
rtl/lsu/ib_lsu_pkg.sv
rtl/lsu/ib_lsu_add.sv
rtl/lsu/ib_lsu_eq.sv
rtl/lsu/ib_lsu_late_or.sv
rtl/lsu/ib_lsu_agu.sv
rtl/lsu/ib_amo_alu.sv
rtl/lsu/ib_lsu_align.sv
rtl/lsu/ib_lsu_ld.sv
rtl/lsu/ib_lsu_wb.sv
rtl/lsu/ib_lsu_resv.sv
rtl/lsu/ib_lsu_ex.sv
rtl/lsu/ib_lsu_port.sv
rtl/lsu/ib_lsu_seq.sv
rtl/lsu/ib_lsu_dcseq.sv
rtl/lsu/ib_store_buffer.sv
rtl/lsu/ib_lsu_me_seq.sv
rtl/lsu/ib_lsu.sv
