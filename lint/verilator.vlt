// Lint waivers of Ibadan-CPU for the Verilator linter; each with its reason.
`verilator_config

// Packages hold encodings and constants for every unit and configuration; some are not used by
// the configuration being linted.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/fault/ib_fault_pkg.sv"
// The fault collector's log and windowed watchdog take the configuration struct like every unit
// module but depend on none of its fields.
lint_off -rule UNUSEDPARAM -file "*rtl/fault/ib_fault_log.sv" -match "*'Cfg'*"
lint_off -rule UNUSEDPARAM -file "*rtl/fault/ib_fault_wdt.sv" -match "*'Cfg'*"
// ib_region() takes the whole configuration struct and reads only the memory-map fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ib_pkg.sv" -match "*function variable*'cfg'*"
// The D-cache geometry functions take the whole configuration struct and read the cache fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dcache/ib_dcache_pkg.sv" -match "*function variable*'cfg'*"

// A reset synchronizer releases synchronously and asserts asynchronously by design: its flops
// take the raw reset on the asynchronous input and a constant on the data path.
lint_off -rule SYNCASYNCNET -file "*rtl/common/ib_rst_sync.sv"
lint_off -rule SYNCASYNCNET -file "*" -match "*u_rst_sync*"

// Outputs of units whose consumers are not built yet (scrubber, second core port of the DTCM)
// are left open in the core complex on purpose.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/ib_complex.sv"
