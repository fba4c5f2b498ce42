// ib_tb_paths.svh: every hierarchical path from the testbench into ib_top, in one place.
`ifndef IB_TB_PATHS_SVH
`define IB_TB_PATHS_SVH

`define IB_TB_DUT ib_tb.u_dut
`define IB_TB_CORE `IB_TB_DUT.u_core

// Core ports observed by the scoreboard and the performance monitors.
`define IB_TB_RETIRE `IB_TB_CORE.retire_o
`define IB_TB_DTCM_VALID `IB_TB_CORE.dtcm_valid_o
`define IB_TB_DTCM_GNT `IB_TB_CORE.dtcm_gnt_i
`define IB_TB_CORE_IRQ `IB_TB_CORE.irq_i

// AXI slave port: a write beat reached a TCM word (cycle after its grant), the 64-bit word's
// address, and the TCM's uncorrectable-merge flag of that beat (same cycle).
`define IB_TB_DMA_WR_VALID `IB_TB_DUT.u_axi_slave.dma_wr_valid_o
`define IB_TB_DMA_WR_ADDR `IB_TB_DUT.u_axi_slave.dma_wr_o.addr
`define IB_TB_DMA_WR_ERR (`IB_TB_DUT.sl_itcm_wr_err | `IB_TB_DUT.sl_dtcm_wr_err)

// TCM RAM words: tcm is itcm or dtcm, b the bank (address bit 3), h the 32-bit half (address
// bit 2), r the macro row of the ib_ram_sp wrapper (word index / macro depth). The word array of
// one macro is `mem` (see ib_ram_sp).
`define IB_TB_TCM_RAM(tcm, b, h) `IB_TB_DUT.u_``tcm``.g_bank[b].u_bank.g_half[h].u_ram
`define IB_TB_TCM_MEM(tcm, b, h,
                      r) `IB_TB_TCM_RAM(tcm, b, h).g_macro.g_row[r].g_col[0].g_m.u_macro.mem

// D-cache and data-master error-event ports (D-cache specification, error handling).
`define IB_TB_DC_EVENTS
// D-cache RAM words (D-cache specification, geometry and RAM organization): data word
// set * 4 + row of way w, 32-bit half h, in macro row r of the ib_ram_sp tiling; tag entry set of
// way w (tag, parity in the top bit). The tag RAMs are one macro in ftl and flops in channel
// (ib_dc_bd_if checks the tiling at elaboration).
`define IB_TB_DC_ARRAYS `IB_TB_DUT.u_dcache.u_arrays
`define IB_TB_DC_DATA_MEM(w, h, r) `IB_TB_DC_ARRAYS.g_way[w].g_half[h].u_data.g_macro.g_row[r].g_col[0].g_m.u_macro.mem
`ifdef IB_CFG_CHANNEL
`define IB_TB_DC_TAG_MEM(w) `IB_TB_DC_ARRAYS.g_way[w].u_tag.g_flop.mem
`else
`define IB_TB_DC_TAG_MEM(w) `IB_TB_DC_ARRAYS.g_way[w].u_tag.g_macro.g_row[0].g_col[0].g_m.u_macro.mem
`endif

`ifdef IB_TB_DC_EVENTS
`define IB_TB_DC_ERR_VALID `IB_TB_DUT.u_dcache.err_valid_o
`define IB_TB_DC_ERR `IB_TB_DUT.u_dcache.err_o
`define IB_TB_DC_ERR_LOST `IB_TB_DUT.u_dcache.err_lost_o
`define IB_TB_AXI_D_ERR_VALID `IB_TB_DUT.u_dcache.axi_err_valid_o
`define IB_TB_AXI_D_ERR `IB_TB_DUT.u_dcache.axi_err_o
`define IB_TB_AXI_D_ERR_LOST `IB_TB_DUT.u_dcache.axi_err_lost_o
`endif

`endif
