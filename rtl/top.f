+incdir+rtl/pkg
rtl/pkg/ib_isa_pkg.sv
rtl/pkg/ib_pkg.sv
rtl/pkg/ib_coh_pkg.sv
-f rtl/common.f
-f rtl/dcache.f
-f rtl/tcm.f
-f rtl/debug.f
-f rtl/fpu.f
-f rtl/core.f
-f rtl/irq.f
-f rtl/fault.f
-f rtl/trace.f
rtl/top/ib_core_clk_ctl.sv
-f rtl/icache.f
rtl/top/ib_iside.sv
rtl/top/ib_dev_bridge.sv
rtl/top/ib_local_regs.sv
rtl/top/ib_mem_attr.sv
rtl/top/ib_cpu.sv
rtl/top/ib_local_sub.sv
rtl/top/ib_dbg_sub.sv
rtl/top/ib_complex.sv
rtl/top/ib_shell.sv
rtl/top/ib_top.sv
-f rtl/lockstep.f
rtl/top/ib_top_ls.sv
