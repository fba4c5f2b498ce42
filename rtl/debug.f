// Run-control debug file list. Paths are relative to the repository root (read with -f), after
// the packages and common cells; before the core list (ib_core and ib_commit use ib_dbg_pkg).
rtl/debug/ib_dbg_pkg.sv
rtl/debug/ib_dbg_abs_pkg.sv
rtl/debug/ib_dbg_trig_pkg.sv
rtl/debug/ib_dbg_core.sv
rtl/debug/ib_dbg_abs.sv
rtl/debug/ib_dbg_apb.sv
rtl/debug/ib_dbg_abs_regs.sv
rtl/debug/ib_dbg_regs.sv
rtl/debug/ib_dbg_trig_regs.sv
rtl/debug/ib_dbg_trig_cmp.sv
rtl/debug/ib_dbg_trig.sv
