// ib_tb_paths.svh: every hierarchical path from the testbench into ib_top, in one place.
`ifndef IB_TB_PATHS_SVH
`define IB_TB_PATHS_SVH

`define IB_TB_DUT ib_tb.u_dut
// The module of the DUT: ib_top, or ib_top_ls behind ib_top's port list in the IB_TB_LS build.
`ifdef IB_TB_LS
`define IB_TB_DUT_MODULE ib_tb_ls_wrap
`else
`define IB_TB_DUT_MODULE ib_top
`endif
// The core complex inside the shell of ib_top (everything but the synchronizers, the debug APB
// domain and the windowed watchdog). In the IB_TB_LS build the DUT is ib_top_ls in lock mode
// behind ib_tb_ls_wrap, and the paths lead to complex 0 (the main) and its shell.
`ifdef IB_TB_LS
`define IB_TB_PAIR `IB_TB_DUT.u_ls
`define IB_TB_CPLX `IB_TB_PAIR.g_core[0].u_core.u_complex
`define IB_TB_SHELL `IB_TB_PAIR.g_core[0].u_core.u_shell
`else
`define IB_TB_CPLX `IB_TB_DUT.u_complex
`define IB_TB_SHELL `IB_TB_DUT.u_shell
`endif
// The CPU of the complex (core, TCM subsystem, instruction and data side), its core-local and
// debug subsystems.
`define IB_TB_CPU `IB_TB_CPLX.u_cpu
`define IB_TB_LOCAL_SUB `IB_TB_CPLX.u_local_sub
`define IB_TB_DBG_SUB `IB_TB_CPLX.u_dbg_sub
`define IB_TB_CORE `IB_TB_CPU.u_core

// Core ports observed by the scoreboard and the performance monitors.
`define IB_TB_RETIRE `IB_TB_CORE.retire_o
// The FP unit's completion records (ib_pkg::ib_fp_done_t), with IB_TB_FP_IFACE (dv/tb.mk defines
// it when ib_pkg has that struct).
`define IB_TB_FP_DONE `IB_TB_CORE.fp_done_o
`define IB_TB_DTCM_VALID `IB_TB_CORE.dtcm_valid_o
`define IB_TB_DTCM_GNT `IB_TB_CORE.dtcm_gnt_i
// The core's DTCM port address, and the store-buffer drain granted by the DTCM with its address.
`define IB_TB_DTCM_ADDR `IB_TB_CORE.dtcm_req_o.addr
`define IB_TB_DTCM_DRAIN_GNT `IB_TB_CPU.dtcm_drain_gnt
`define IB_TB_DRAIN_ADDR `IB_TB_CPU.drain_req.addr
`define IB_TB_CORE_IRQ `IB_TB_CORE.irq_i
// Core fetch port: request, block address, grant, response valid.
`define IB_TB_IMEM_VALID `IB_TB_CORE.imem_valid_o
`define IB_TB_IMEM_ADDR `IB_TB_CORE.imem_req_o.addr
`define IB_TB_IMEM_GNT `IB_TB_CORE.imem_gnt_i
`define IB_TB_IMEM_RVALID `IB_TB_CORE.imem_rsp_valid_i

// What the pipeline waits on (interrupt latency cases): divider busy, device access waiting,
// AMO in ME, fence in ME waiting for the store-buffer drain.
`define IB_TB_LSU `IB_TB_CORE.u_be.u_lsu
`define IB_TB_WAIT_DIV `IB_TB_CORE.perf_div_busy
`define IB_TB_WAIT_DEV `IB_TB_CORE.perf_dev_wait
`define IB_TB_WAIT_AMO (`IB_TB_LSU.me_vld_q && (`IB_TB_LSU.me_q.kind == ib_lsu_pkg::LSK_AMO))
`define IB_TB_CORE_GATED `IB_TB_CPU.u_core_clk_ctl.gated_o
`define IB_TB_WAIT_DRAIN \
  (`IB_TB_LSU.me_vld_q && (`IB_TB_LSU.me_q.kind == ib_lsu_pkg::LSK_FENCE) && !`IB_TB_LSU.sb_empty)

// AXI slave port: a write beat reached a TCM word (cycle after its grant), the 64-bit word's
// address, and the TCM's uncorrectable-merge flag of that beat (same cycle).
`define IB_TB_DMA_WR_VALID `IB_TB_CPU.u_tcm_sub.u_axi_slave.dma_wr_valid_o
`define IB_TB_DMA_WR_ADDR `IB_TB_CPU.u_tcm_sub.u_axi_slave.dma_wr_o.addr
`define IB_TB_DMA_WR_ERR \
  (`IB_TB_CPU.u_tcm_sub.sl_itcm_wr_err | `IB_TB_CPU.u_tcm_sub.sl_dtcm_wr_err)

// TCM error events, scrubber pass pulses and scrub counters (index 0 ITCM, 1 DTCM; counters
// words, corrected, uncorrectable, passes).
`define IB_TB_ITCM_ERR_VALID `IB_TB_CPLX.itcm_err_valid
`define IB_TB_ITCM_ERR `IB_TB_CPLX.itcm_err
`define IB_TB_DTCM_ERR_VALID `IB_TB_CPLX.dtcm_err_valid
`define IB_TB_DTCM_ERR `IB_TB_CPLX.dtcm_err
`define IB_TB_SCRUB_PASS `IB_TB_CPU.u_tcm_sub.scrub_cnt_pass
`define IB_TB_SCRUB_VALID `IB_TB_CPU.u_tcm_sub.scrub_valid
`define IB_TB_SCRUB_GNT `IB_TB_CPU.u_tcm_sub.scrub_gnt
`define IB_TB_SCRUB_REQ `IB_TB_CPU.u_tcm_sub.scrub_req
`define IB_TB_SCRUB_CNT `IB_TB_CPU.u_tcm_sub.u_tcm_regs.cnt_q

// TCM RAM words: tcm is itcm or dtcm, b the bank (address bit 3), h the 32-bit half (address
// bit 2), r the macro row of the ib_ram_sp wrapper (word index / macro depth). The word array of
// one macro is `mem` (see ib_ram_sp).
`define IB_TB_TCM_RAM(tcm, b, h) \
  `IB_TB_CPU.u_tcm_sub.u_``tcm``.g_bank[b].u_bank.g_half[h].u_ram
`define IB_TB_TCM_MEM(tcm, b, h,
                      r) `IB_TB_TCM_RAM(tcm, b, h).g_macro.g_row[r].g_col[0].g_m.u_macro.mem
// A backdoor write of a TCM word; in the IB_TB_LS build it writes both complexes' RAMs, which
// start alike in lock mode (the word widened to the macro model's width: 64 bits in channel).
`ifdef IB_TB_LS
`define IB_TB_TCM_RAM1(tcm, b, h) \
  `IB_TB_PAIR.g_core[1].u_core.u_complex.u_cpu.u_tcm_sub.u_``tcm``.g_bank[b].u_bank.g_half[h].u_ram
`define IB_TB_TCM_MEM1(tcm, b, h, r) \
  `IB_TB_TCM_RAM1(tcm, b, h).g_macro.g_row[r].g_col[0].g_m.u_macro.mem
`define IB_TB_TCM_WR(tcm, b, h, r, a, v) \
  {`IB_TB_TCM_MEM(tcm, b, h, r) [a], `IB_TB_TCM_MEM1(tcm, b, h, r) [a]} = \
      {2{($bits(`IB_TB_TCM_MEM(tcm, b, h, r) [a]))'(v)}}
`else
`define IB_TB_TCM_WR(tcm, b, h, r, a, v) `IB_TB_TCM_MEM(tcm, b, h, r) [a] = v
`endif

// D-cache and data-master error-event ports (D-cache specification, error handling).
`define IB_TB_DC_EVENTS
// D-cache RAM words (D-cache specification, geometry and RAM organization): data word
// set * 4 + row of way w, 32-bit half h, in macro row r of the ib_ram_sp tiling; tag entry set of
// way w (tag, parity in the top bit). The tag RAMs are one macro in ftl and flops in channel
// (ib_dc_bd_if checks the tiling at elaboration).
`define IB_TB_DC_ARRAYS `IB_TB_CPU.u_dside.u_l1.u_dcache.u_arrays
`define IB_TB_DC_DATA_MEM(
    w, h, r) `IB_TB_DC_ARRAYS.g_way[w].g_half[h].u_data.g_macro.g_row[r].g_col[0].g_m.u_macro.mem
`ifdef IB_CFG_CHANNEL
`define IB_TB_DC_TAG_MEM(w) `IB_TB_DC_ARRAYS.g_way[w].u_tag.g_flop.mem
`else
`define IB_TB_DC_TAG_MEM(
    w) `IB_TB_DC_ARRAYS.g_way[w].u_tag.g_macro.g_row[0].g_col[0].g_m.u_macro.mem
`endif

`ifdef IB_TB_DC_EVENTS
`define IB_TB_DC_ERR_VALID `IB_TB_CPU.u_dside.err_valid_o
`define IB_TB_DC_ERR `IB_TB_CPU.u_dside.err_o
`define IB_TB_AXI_D_ERR_VALID `IB_TB_CPU.u_dside.axi_err_valid_o
`define IB_TB_AXI_D_ERR `IB_TB_CPU.u_dside.axi_err_o
`endif

// Core-local register block: the device bridge's one-cycle access and the block's answer (the
// interrupt-controller model of the testbench follows the register writes and checks the reads).
`define IB_TB_LREG_VALID `IB_TB_LOCAL_SUB.local_valid
`define IB_TB_LREG_REQ `IB_TB_LOCAL_SUB.local_req
`define IB_TB_LREG_RSP `IB_TB_LOCAL_SUB.local_rsp

// Fault collector (ib_fault) and the core-local block's access at the device bridge.
`define IB_TB_FAULT `IB_TB_LOCAL_SUB.u_fault
`define IB_TB_WDT `IB_TB_SHELL.u_wdt
`define IB_TB_LOCAL `IB_TB_LOCAL_SUB.u_local_regs

// I-cache RAM models (the I-cache chapter of the specification): tag entry array of way w (first
// copy) and data column c of the lower and upper half of way w.
`define IB_TB_IC `IB_TB_CPU.u_iside.u_l1.u_icache
`define IB_TB_IC_WAY(w) `IB_TB_IC.u_ram.u_arrays.g_way[w]
`ifdef IB_CFG_CHANNEL
`define IB_TB_IC_TAG_MEM(w) `IB_TB_IC_WAY(w).u_tag.g_flop.mem
`else
`define IB_TB_IC_TAG_MEM(w) `IB_TB_IC_WAY(w).u_tag.g_macro.g_row[0].g_col[0].g_m.u_macro.mem
`endif
`define IB_TB_IC_DATA_LO_MEM(w, c) \
    `IB_TB_IC_WAY(w).u_data_lo.g_macro.g_row[0].g_col[c].g_m.u_macro.mem
`define IB_TB_IC_DATA_HI_MEM(w, c) \
    `IB_TB_IC_WAY(w).u_data_hi.g_macro.g_row[0].g_col[c].g_m.u_macro.mem
// Error-event ports of the I-cache and of the AXI instruction master
`define IB_TB_IC_ERR_VALID `IB_TB_IC.err_valid_o
`define IB_TB_IC_ERR `IB_TB_IC.err_o
`define IB_TB_IM_ERR_VALID `IB_TB_CPU.u_iside.g_bridge.u_bridge.u_master.err_valid_o
`define IB_TB_IM_ERR `IB_TB_CPU.u_iside.g_bridge.u_bridge.u_master.err_o
// Run-control debug: halt and resume requests of the debug registers, the core halted (latency
// measurements of the debug tests).
`define IB_TB_DBG_HALT_REQ `IB_TB_CPLX.dbg_ctrl.halt_req
`define IB_TB_DBG_RESUME_REQ `IB_TB_CPLX.dbg_ctrl.resume_req
`define IB_TB_DBG_HALTED `IB_TB_CPLX.core_halted
// Abstract command running (ABSSTATUS.BUSY; command latency measurements)
`define IB_TB_DBG_ABS_BUSY `IB_TB_DBG_SUB.u_dbg_regs.u_abs_regs.busy_q
// Debug cover points: halt cause, the command engine's start pulse with the decoded command,
// ABSSTATUS.ERR; commit's trigger stops of WB slot 0 and slot 1 (exception or halt), the
// uops there and the trigger registers.
`define IB_TB_DBG_CAUSE `IB_TB_CPLX.dbg_sts.cause
`define IB_TB_DBG_ABS_REGS `IB_TB_DBG_SUB.u_dbg_regs.u_abs_regs
`define IB_TB_DBG_COMMIT `IB_TB_CORE.u_be.u_wb.u_commit
`define IB_TB_DBG_TRIG_STOP(s) \
  ((s) == 0 ? (`IB_TB_DBG_COMMIT.exc0 || `IB_TB_DBG_COMMIT.trig_halt0) \
            : (`IB_TB_DBG_COMMIT.trap1 || `IB_TB_DBG_COMMIT.trig_halt1))
`define IB_TB_DBG_WB_UOP(s) `IB_TB_DBG_COMMIT.wb_i[s].uop
`define IB_TB_DBG_TRIG_CFG `IB_TB_CPLX.dbg_trig_cfg

// Core writes granted into the TCMs, at the ports of the TCM subsystem (TCM chapter, ports):
// the DTCM and ITCM data ports (request, grant, payload) and the store-buffer drain into either
// TCM (reference exclusive monitor of the AXI slave port).
`define IB_TB_TCM_SUB `IB_TB_CPU.u_tcm_sub
`define IB_TB_CWR_DTCM_VALID `IB_TB_TCM_SUB.dtcm_d_valid_i
`define IB_TB_CWR_DTCM_GNT `IB_TB_TCM_SUB.dtcm_d_gnt_o
`define IB_TB_CWR_DTCM_REQ `IB_TB_TCM_SUB.dtcm_d_req_i
`define IB_TB_CWR_ITCM_VALID `IB_TB_TCM_SUB.itcm_d_valid_i
`define IB_TB_CWR_ITCM_GNT `IB_TB_TCM_SUB.itcm_d_gnt_o
`define IB_TB_CWR_ITCM_REQ `IB_TB_TCM_SUB.itcm_d_req_i
`define IB_TB_CWR_DRAIN_VALID \
  ((`IB_TB_TCM_SUB.itcm_drain_valid_i && `IB_TB_TCM_SUB.itcm_drain_gnt_o) || \
   (`IB_TB_TCM_SUB.dtcm_drain_valid_i && `IB_TB_TCM_SUB.dtcm_drain_gnt_o))
`define IB_TB_CWR_DRAIN_REQ `IB_TB_TCM_SUB.drain_req_i

`endif
