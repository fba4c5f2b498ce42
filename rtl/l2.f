// The shared L2 of the two-core cluster; needs rtl/pkg and the common cells first. Paths are
// relative to the repository root (read with -f from there).
rtl/l2/ib_l2_pkg.sv
rtl/l2/ib_l2.sv
