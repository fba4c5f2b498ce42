// Lint waivers of Ibadan-CPU for the Verilator linter; each with its reason.
`verilator_config

// Packages hold encodings and constants for every unit and configuration; some are not used by
// the configuration being linted.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/fault/ib_fault_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/fpu/ib_fpu_pkg.sv"
// The FP classification reads the exponent and fraction of its operand, not the sign.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpu/ib_fpu_pkg.sv" -match "*function variable*'x'*"
// The FP commit-state function reads the commit fields of the cycle's commit and flush, not the
// flush.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpu/ib_fpu_pkg.sv" -match "*function variable*'k'*"
// The fault collector's log and windowed watchdog and the lockstep unit take the configuration
// struct like every unit module but depend on none of its fields.
lint_off -rule UNUSEDPARAM -file "*rtl/fault/ib_fault_log.sv" -match "*'Cfg'*"
lint_off -rule UNUSEDPARAM -file "*rtl/fault/ib_fault_wdt.sv" -match "*'Cfg'*"
lint_off -rule UNUSEDPARAM -file "*rtl/lockstep/ib_lockstep.sv" -match "*'Cfg'*"
// ib_region() takes the whole configuration struct and reads only the memory-map fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ib_pkg.sv" -match "*function variable*'cfg'*"
// The D-cache geometry functions take the whole configuration struct and read the cache fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dcache/ib_dcache_pkg.sv" -match "*function variable*'cfg'*"

// A reset synchronizer releases synchronously and asserts asynchronously by design: its flops
// take the raw reset on the asynchronous input and a constant on the data path.
lint_off -rule SYNCASYNCNET -file "*rtl/common/ib_rst_sync.sv"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_rst_sync*"

// The lockstep taps and page of the complex are used by ib_top_ls only; ib_top leaves them open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/ib_top.sv"
// The split-lock package is read with the whole file list; ib_top uses none of it.
lint_off -rule UNUSEDPARAM -file "*rtl/lockstep/ib_ls_pkg.sv"
// The core complex of ib_top_ls takes its resets in the struct of its inputs (ib_ls_core): the
// shell's synchronized resets, or in lock mode the lockstep unit's delayed ones, by design.
lint_off -rule SYNCASYNCNET -file "*rtl/top/ib_complex.sv" -match "*g_core*u_core.u_complex.rst_*"
lint_off -rule SYNCASYNCNET -file "*rtl/lockstep/ib_ls_core.sv" -match "*u_core.cplx_in_i*"
// The L2's helper functions take whole line addresses, entries and the configuration struct and
// read some of their fields; its package holds constants for both configurations.
lint_off -rule UNUSEDSIGNAL -file "*rtl/l2/*.sv" -match "*function variable*"
lint_off -rule UNUSEDPARAM -file "*rtl/l2/ib_l2_pkg.sv"
// The L2's transaction table takes the configuration struct like every unit module but depends
// on none of its fields.
lint_off -rule UNUSEDPARAM -file "*rtl/l2/ib_l2_ttab.sv" -match "*'Cfg'*"
