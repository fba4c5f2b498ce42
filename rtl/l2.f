// The shared L2 of the two-core cluster; needs rtl/pkg and the common cells first. Paths are
// relative to the repository root (read with -f from there).
rtl/l2/ib_l2_pkg.sv
rtl/l2/ib_l2_tag_dir.sv
rtl/l2/ib_l2_data.sv
rtl/l2/ib_l2_ttab.sv
rtl/l2/ib_l2_waysel.sv
rtl/l2/ib_l2_dec.sv
rtl/l2/ib_l2_rspq.sv
rtl/l2/ib_l2_dchk.sv
rtl/l2/ib_l2_arb.sv
rtl/l2/ib_l2_bank.sv
rtl/l2/ib_l2_mshr.sv
rtl/l2/ib_l2_wbb.sv
rtl/l2/ib_l2_snoop.sv
rtl/l2/ib_l2_axi_ns.sv
rtl/l2/ib_l2_axi.sv
rtl/l2/ib_l2_port.sv
rtl/l2/ib_l2_ctrl.sv
rtl/l2/ib_l2.sv
