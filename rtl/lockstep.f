// Lockstep unit of the split-lock pair ib_top_ls. Paths are relative to the repository root (read
// with -f), after the packages and common cells.
rtl/lockstep/ib_ls_pkg.sv
rtl/lockstep/ib_ls_delay.sv
rtl/lockstep/ib_ls_rst_delay.sv
rtl/lockstep/ib_ls_cmp.sv
rtl/lockstep/ib_ls_ctrl.sv
rtl/lockstep/ib_lockstep.sv
rtl/lockstep/ib_ls_core.sv
