// D-cache, its uncached and device paths and the AXI4 data master; needs rtl/pkg and the common
// cells first. Paths are relative to the repository root (read with -f from there).
rtl/dcache/ib_dcache_pkg.sv
rtl/dcache/ib_dcache_arrays.sv
rtl/dcache/ib_dcache_mshr.sv
rtl/dcache/ib_dcache_wbb.sv
rtl/dcache/ib_dcache_uc.sv
rtl/dcache/ib_dcache_lk_victim.sv
rtl/dcache/ib_dcache_lk_tag.sv
rtl/dcache/ib_dcache_lk_state.sv
rtl/dcache/ib_dcache_lk_act.sv
rtl/dcache/ib_dcache_lookup.sv
rtl/dcache/ib_dcache_held.sv
rtl/dcache/ib_dcache_ldq.sv
rtl/dcache/ib_dcache_l0.sv
rtl/dcache/ib_dcache_cacheable.sv
rtl/dcache/ib_dcache_ctrl.sv
rtl/dcache/ib_dcache_eng.sv
rtl/dcache/ib_dcache_inject.sv
rtl/dcache/ib_axi_dmaster.sv
rtl/dcache/ib_dcoh_axi_bridge.sv
rtl/dcache/ib_dcache_memport.sv
rtl/dcache/ib_dcache_snoop.sv
rtl/dcache/ib_dcache_wbuf.sv
rtl/dcache/ib_dcache_ncpath.sv
rtl/dcache/ib_dcache_l1.sv
rtl/dcache/ib_dcache.sv
rtl/dcache/ib_dside.sv
