// TCM controller and AXI4 slave port. Paths are relative to the repository root (read with -f
// from there). Needs +incdir+rtl/pkg, the packages (ib_isa_pkg, ib_pkg) and the common cells
// before it.
rtl/tcm/ib_tcm_pkg.sv
rtl/tcm/ib_axi_slave_pkg.sv
rtl/tcm/ib_tcm_bank.sv
rtl/tcm/ib_tcm_arb.sv
rtl/tcm/ib_tcm_err_events.sv
rtl/tcm/ib_tcm_ctrl.sv
rtl/tcm/ib_tcm_scrub.sv
rtl/tcm/ib_tcm_regs.sv
rtl/tcm/ib_axi_burst.sv
rtl/tcm/ib_axi_slave_beat.sv
rtl/tcm/ib_axi_slave_wr.sv
rtl/tcm/ib_axi_slave_rd.sv
rtl/tcm/ib_axi_excl_mon.sv
rtl/tcm/ib_axi_slave.sv
rtl/tcm/ib_tcm_sub.sv
