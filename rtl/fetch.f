// Fetch and branch prediction (ib_fetch); needs rtl/pkg first. Paths relative to the repository
// root (read with -f from there).
rtl/fetch/ib_fetch_pkg.sv
rtl/fetch/ib_btb.sv
rtl/fetch/ib_gshare.sv
rtl/fetch/ib_ras.sv
rtl/fetch/ib_bpu_seg.sv
rtl/fetch/ib_bpu.sv
rtl/fetch/ib_realign.sv
rtl/fetch/ib_iq.sv
rtl/fetch/ib_fetch.sv
