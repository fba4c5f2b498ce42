// I-cache and AXI4 instruction master, file list. Paths are relative to the repository root (read
// with -f from there). Needs the packages (rtl/pkg) and the common cells (common.f) before it.
rtl/icache/ib_icache_pkg.sv
rtl/icache/ib_icache_arrays.sv
rtl/icache/ib_icache_lookup.sv
rtl/icache/ib_icache_plru.sv
rtl/icache/ib_icache_maint.sv
rtl/icache/ib_icache_lfb.sv
rtl/icache/ib_icache_prefetch.sv
rtl/icache/ib_icache_ram.sv
rtl/icache/ib_icache.sv
rtl/icache/ib_axi_imaster.sv
rtl/icache/ib_icache_l1.sv
rtl/icache/ib_icoh_axi_bridge.sv
