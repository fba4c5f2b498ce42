// ib_tb_paths.svh: every hierarchical path from the testbench into ib_top, in one place.
// IB_TB_RTL is defined by the build when ib_top contains the core and the TCMs; without it the
// probes read idle values and the TCM backdoor is unavailable (tests that need it fail).
`ifndef IB_TB_PATHS_SVH
`define IB_TB_PATHS_SVH

`define IB_TB_DUT ib_tb.u_dut
`define IB_TB_CORE `IB_TB_DUT.u_core

// Core ports observed by the scoreboard and the performance monitors.
`define IB_TB_RETIRE `IB_TB_CORE.retire_o
`define IB_TB_DTCM_VALID `IB_TB_CORE.dtcm_valid_o
`define IB_TB_DTCM_GNT `IB_TB_CORE.dtcm_gnt_i
`define IB_TB_CORE_IRQ `IB_TB_CORE.irq_i

// TCM RAM words: tcm is itcm or dtcm, b the bank (address bit 3), h the 32-bit half (address
// bit 2), r the macro row of the ib_ram_sp wrapper (word index / macro depth). The word array of
// one macro is `mem` (see ib_ram_sp).
`define IB_TB_TCM_RAM(tcm, b, h) `IB_TB_DUT.u_``tcm``.g_bank[b].u_bank.g_half[h].u_ram
`define IB_TB_TCM_MEM(tcm, b, h,
                      r) `IB_TB_TCM_RAM(tcm, b, h).g_macro.g_row[r].g_col[0].g_m.u_macro.mem

`endif
