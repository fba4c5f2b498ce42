// Fault collector and watchdogs. Paths are relative to the repository root (read with -f from
// there). Needs +incdir+rtl/pkg, the packages (ib_isa_pkg, ib_pkg) and the common cells before
// it.
rtl/fault/ib_fault_pkg.sv
rtl/fault/ib_fault_log.sv
rtl/fault/ib_fault_rwdt.sv
rtl/fault/ib_fault_wdt.sv
rtl/fault/ib_fault_regs.sv
rtl/fault/ib_fault.sv
