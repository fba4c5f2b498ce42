// Testbench sources of ib_tb (after the RTL file list and the model's DPI package).
+incdir+dv/tb
+incdir+dv/agents/axi
+incdir+dv/agents/axi_mem
+incdir+dv/agents/axi_dma
+incdir+dv/agents/periph
+incdir+dv/agents/irq
+incdir+dv/agents/apb
+incdir+dv/env
+incdir+dv/gen
+incdir+dv/tests
dv/tb/ib_clk_rst_if.sv
dv/tb/ib_axi_if.sv
dv/tb/ib_periph_if.sv
dv/tb/ib_irq_if.sv
dv/tb/ib_apb_if.sv
dv/tb/ib_probe_if.sv
dv/tb/ib_tcm_bd_if.sv
dv/tb/ib_dc_probe_if.sv
dv/tb/ib_dc_bd_if.sv
dv/tb/ib_fault_if.sv
dv/tb/ib_ic_bd_if.sv
dv/tb/ib_tcm_wr_if.sv
dv/tb/ib_ls_if.sv
dv/tb/ib_axi_sva.sv
dv/tb/ib_apb_sva.sv
dv/tb/ib_periph_sva.sv
dv/tb/ib_sig_sva.sv
dv/tb/ib_lsu_sb_sva.sv
dv/tb/ib_top_bind.sv
dv/agents/axi/ib_axi_pkg.sv
dv/agents/axi_mem/ib_axi_mem_pkg.sv
dv/agents/axi_dma/ib_axi_dma_pkg.sv
dv/agents/periph/ib_periph_pkg.sv
dv/agents/irq/ib_irq_pkg.sv
dv/agents/apb/ib_apb_pkg.sv
dv/env/ib_env_pkg.sv
dv/gen/ib_gen_pkg.sv
dv/tests/ib_tests_pkg.sv
dv/tb/ib_tb.sv
