// CSR file list: CSR file, counters, PMP registers and checkers. Paths are relative to the
// repository root (read with -f), after the package and common-cell lists.
rtl/csr/ib_pmp_pkg.sv
rtl/csr/ib_pmp_match.sv
rtl/csr/ib_pmp_grant.sv
rtl/csr/ib_pmp_sel.sv
rtl/csr/ib_pmp_perm.sv
rtl/csr/ib_counters.sv
rtl/csr/ib_csr_pmp.sv
rtl/csr/ib_csr_cache.sv
rtl/csr/ib_csr_fp.sv
rtl/csr/ib_csr_trap.sv
rtl/csr/ib_csr_intr.sv
rtl/csr/ib_csr.sv
