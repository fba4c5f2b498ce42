// CSR file list: CSR file, counters and PMP registers. Paths are relative to the repository root
// (read with -f), after the package and common-cell lists.
rtl/csr/ib_counters.sv
rtl/csr/ib_csr_pmp.sv
rtl/csr/ib_csr_cache.sv
rtl/csr/ib_csr.sv
