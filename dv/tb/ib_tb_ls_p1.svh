// ib_tb_ls_p1.svh: port set 1 of the split-lock pair in the testbench top (IB_TB_LS build,
// included by ib_tb): complex 1's probes, the same as complex 0's (ib_tb_paths.svh with the
// complex and shell paths of complex 1), and the idle values of port set 1's inputs until an
// agent drives them (split-mode tests without port set 1's environment).

`undef IB_TB_CPLX
`undef IB_TB_SHELL
`define IB_TB_CPLX `IB_TB_PAIR.g_core[1].u_core.u_complex
`define IB_TB_SHELL `IB_TB_PAIR.g_core[1].u_core.u_shell

initial begin
  axi_i1_if.bus_bytes    = AxiSw;
  axi_d1_if.bus_bytes    = AxiSw;
  irq1_if.num_src        = IrqN;
  axi_i1_if.arready      = 1'b0;
  axi_i1_if.rvalid       = 1'b0;
  axi_i1_if.rid          = '0;
  axi_i1_if.rdata        = '0;
  axi_i1_if.rresp        = '0;
  axi_i1_if.rlast        = 1'b0;
  axi_d1_if.awready      = 1'b0;
  axi_d1_if.wready       = 1'b0;
  axi_d1_if.bvalid       = 1'b0;
  axi_d1_if.bid          = '0;
  axi_d1_if.bresp        = '0;
  axi_d1_if.arready      = 1'b0;
  axi_d1_if.rvalid       = 1'b0;
  axi_d1_if.rid          = '0;
  axi_d1_if.rdata        = '0;
  axi_d1_if.rresp        = '0;
  axi_d1_if.rlast        = 1'b0;
  periph1_if.rvalid      = 1'b0;
  periph1_if.rdata       = '0;
  periph1_if.err         = 1'b0;
  irq1_if.irq            = '0;
  irq1_if.nmi            = 1'b0;
  probe1_if.fetch_enable = 1'b0;
  probe1_if.boot_addr    = Cfg.ItcmBase;
  probe1_if.hart_id      = 32'h1;
end

// Port set 1's clock domains are port set 0's clocks: the same periods.
assign core1_cr.period_ps  = core_cr.period_ps;
assign wdt1_cr.period_ps   = wdt_cr.period_ps;
assign dbg_nc_cr.period_ps = dbg_cr.period_ps;

// Write channels of the read-only instruction master stay idle.
assign axi_i1_if.awvalid   = 1'b0;
assign axi_i1_if.wvalid    = 1'b0;
assign axi_i1_if.bready    = 1'b0;

assign probe1_if.retire    = `IB_TB_RETIRE;
`ifdef IB_TB_FP_IFACE
for (genvar s = 0; s < 2; s++) begin : g_fp_ret1
  assign probe1_if.ret_frd_we[s]    = `IB_TB_RETIRE[s].frd_we;
  assign probe1_if.ret_frd[s]       = `IB_TB_RETIRE[s].frd;
  assign probe1_if.ret_frd_wdata[s] = `IB_TB_RETIRE[s].frd_wdata;
  assign probe1_if.ret_fp_late[s]   = `IB_TB_RETIRE[s].fp_late;
  assign probe1_if.ret_fp_tag[s]    = `IB_TB_RETIRE[s].fp_tag;
  assign probe1_if.ret_fflags[s]    = `IB_TB_RETIRE[s].fflags;
end
assign probe1_if.fp_done_valid  = `IB_TB_FP_DONE.valid;
assign probe1_if.fp_done_tag    = `IB_TB_FP_DONE.tag;
assign probe1_if.fp_done_frd    = `IB_TB_FP_DONE.frd;
assign probe1_if.fp_done_wdata  = `IB_TB_FP_DONE.frd_wdata;
assign probe1_if.fp_done_fflags = `IB_TB_FP_DONE.fflags;
`else
assign probe1_if.ret_frd_we     = '0;
assign probe1_if.ret_frd        = '0;
assign probe1_if.ret_frd_wdata  = '0;
assign probe1_if.ret_fp_late    = '0;
assign probe1_if.ret_fp_tag     = '0;
assign probe1_if.ret_fflags     = '0;
assign probe1_if.fp_done_valid  = 1'b0;
assign probe1_if.fp_done_tag    = '0;
assign probe1_if.fp_done_frd    = '0;
assign probe1_if.fp_done_wdata  = '0;
assign probe1_if.fp_done_fflags = '0;
`endif
assign probe1_if.dtcm_valid = `IB_TB_DTCM_VALID;
assign probe1_if.dtcm_gnt = `IB_TB_DTCM_GNT;
assign probe1_if.dtcm_addr = `IB_TB_DTCM_ADDR;
assign probe1_if.dtcm_drain_gnt = `IB_TB_DTCM_DRAIN_GNT;
assign probe1_if.drain_addr = `IB_TB_DRAIN_ADDR;
assign probe1_if.core_irq = `IB_TB_CORE_IRQ;
assign probe1_if.dma_wr_valid = `IB_TB_DMA_WR_VALID;
assign probe1_if.dma_wr_addr = `IB_TB_DMA_WR_ADDR;
assign probe1_if.dma_wr_err = `IB_TB_DMA_WR_ERR;
assign probe1_if.core_wait = {
  `IB_TB_CORE_GATED, `IB_TB_WAIT_DRAIN, `IB_TB_WAIT_AMO, `IB_TB_WAIT_DEV, `IB_TB_WAIT_DIV
};
assign probe1_if.itcm_err_valid = `IB_TB_ITCM_ERR_VALID;
assign probe1_if.itcm_err = `IB_TB_ITCM_ERR;
assign probe1_if.dtcm_err_valid = `IB_TB_DTCM_ERR_VALID;
assign probe1_if.dtcm_err = `IB_TB_DTCM_ERR;
assign probe1_if.scrub_pass = `IB_TB_SCRUB_PASS;
assign probe1_if.scrub_valid = `IB_TB_SCRUB_VALID;
assign probe1_if.scrub_gnt = `IB_TB_SCRUB_GNT;
assign probe1_if.scrub_bank[0] = `IB_TB_SCRUB_REQ[0].addr[3];
assign probe1_if.scrub_bank[1] = `IB_TB_SCRUB_REQ[1].addr[3];
assign probe1_if.scrub_cnt = `IB_TB_SCRUB_CNT;
// Fault collector
assign fault1_if.core_rst_n = `IB_TB_FAULT.rst_ni;
assign fault1_if.ev_valid = `IB_TB_FAULT.ev_valid;
assign fault1_if.ev = `IB_TB_FAULT.ev;
assign fault1_if.reg_valid = `IB_TB_FAULT.reg_valid_i;
assign fault1_if.reg_req = `IB_TB_FAULT.reg_req_i;
assign fault1_if.reg_rsp = `IB_TB_FAULT.reg_rsp_o;
assign fault1_if.retire_insn = `IB_TB_FAULT.retire_valid_i;
assign fault1_if.retire_pc = `IB_TB_FAULT.retire_pc_i;
assign fault1_if.fetch_enable = `IB_TB_FAULT.fetch_enable_i;
assign fault1_if.halted = `IB_TB_FAULT.halted_i;
assign fault1_if.wfi = `IB_TB_FAULT.wfi_i;
assign fault1_if.nmi_ack = `IB_TB_FAULT.nmi_ack_i;
assign fault1_if.nmi = `IB_TB_FAULT.nmi_o;
assign fault1_if.fault = `IB_TB_FAULT.fault_o;
assign fault1_if.safe_state = `IB_TB_FAULT.safe_state_o;
assign fault1_if.reset_req = `IB_TB_FAULT.reset_req_o;
assign fault1_if.axi_timeout_limit = `IB_TB_FAULT.axi_timeout_limit_o;
assign fault1_if.periph_timeout_limit = `IB_TB_FAULT.periph_timeout_limit_o;
assign fault1_if.inject = `IB_TB_FAULT.inject_o;
assign fault1_if.inject_ack = `IB_TB_FAULT.inject_ack_i;
assign fault1_if.w_rst_n = `IB_TB_WDT.rst_wdt_n;
assign fault1_if.w_cfg_valid = `IB_TB_WDT.w_cfg_valid;
assign fault1_if.w_cfg = `IB_TB_WDT.w_cfg_data;
assign fault1_if.w_kick = `IB_TB_WDT.w_kick;
assign fault1_if.local_valid = `IB_TB_LOCAL.req_valid_i;
assign fault1_if.local_req = `IB_TB_LOCAL.req_i;
assign fault1_if.local_rsp = `IB_TB_LOCAL.rsp_o;
assign probe1_if.imem_valid = `IB_TB_IMEM_VALID;
assign probe1_if.imem_addr = `IB_TB_IMEM_ADDR;
assign probe1_if.imem_gnt = `IB_TB_IMEM_GNT;
assign probe1_if.imem_rvalid = `IB_TB_IMEM_RVALID;
assign probe1_if.ic_err_valid = `IB_TB_IC_ERR_VALID;
assign probe1_if.ic_err = `IB_TB_IC_ERR;
assign probe1_if.im_err_valid = `IB_TB_IM_ERR_VALID;
assign probe1_if.im_err = `IB_TB_IM_ERR;
`ifdef IB_TB_DC_EVENTS
assign dc_probe1_if.connected     = 1'b1;
assign dc_probe1_if.dc_err_valid  = `IB_TB_DC_ERR_VALID;
assign dc_probe1_if.dc_err        = `IB_TB_DC_ERR;
assign dc_probe1_if.axi_err_valid = `IB_TB_AXI_D_ERR_VALID;
assign dc_probe1_if.axi_err       = `IB_TB_AXI_D_ERR;
`else
assign dc_probe1_if.connected     = 1'b0;
assign dc_probe1_if.dc_err_valid  = 1'b0;
assign dc_probe1_if.dc_err        = '0;
assign dc_probe1_if.axi_err_valid = 1'b0;
assign dc_probe1_if.axi_err       = '0;
`endif
assign probe1_if.dbg_halt_req   = `IB_TB_DBG_HALT_REQ;
assign probe1_if.dbg_resume_req = `IB_TB_DBG_RESUME_REQ;
assign probe1_if.dbg_halted     = `IB_TB_DBG_HALTED;
assign probe1_if.dbg_abs_busy   = `IB_TB_DBG_ABS_BUSY;
assign probe1_if.dbg_cause      = `IB_TB_DBG_CAUSE;
assign probe1_if.dbg_abs_start  = `IB_TB_DBG_ABS_REGS.start_q;
assign probe1_if.dbg_abs_kind   = `IB_TB_DBG_ABS_REGS.kind_q;
assign probe1_if.dbg_abs_size   = `IB_TB_DBG_ABS_REGS.size_q;
assign probe1_if.dbg_abs_err    = `IB_TB_DBG_ABS_REGS.err_q;
for (genvar s = 0; s < 2; s++) begin : g_dbg_trig_probe1
  logic [ib_pkg::IbDbgTriggers-1:0] load_kind;
  logic [ib_pkg::IbDbgTriggers-1:0] store_kind;
  for (genvar i = 0; i < ib_pkg::IbDbgTriggers; i++) begin : g_kind
    assign load_kind[i]  = `IB_TB_DBG_TRIG_CFG[i].load;
    assign store_kind[i] = `IB_TB_DBG_TRIG_CFG[i].store;
  end
  assign probe1_if.dbg_trig_stop[s] = `IB_TB_DBG_TRIG_STOP(s) && |`IB_TB_DBG_WB_UOP(s).trig_hit;
  assign probe1_if.dbg_trig_halt[s] = `IB_TB_DBG_WB_UOP(s).trig_halt;
  assign probe1_if.dbg_trig_load[s] = |(
      `IB_TB_DBG_WB_UOP(s).trig_hit
      & load_kind) && (
      `IB_TB_DBG_WB_UOP(s).mem_op
      inside {ib_pkg::MEM_LOAD, ib_pkg::MEM_LR, ib_pkg::MEM_AMO});
  assign probe1_if.dbg_trig_store[s] = |(
      `IB_TB_DBG_WB_UOP(s).trig_hit
      & store_kind) && (
      `IB_TB_DBG_WB_UOP(s).mem_op
      inside {ib_pkg::MEM_STORE, ib_pkg::MEM_SC, ib_pkg::MEM_AMO});
end

// Core-local register block accesses for the interrupt-controller model
assign irq1_if.local_valid = `IB_TB_LREG_VALID;
assign irq1_if.local_addr  = `IB_TB_LREG_REQ.addr;
assign irq1_if.local_we    = `IB_TB_LREG_REQ.we;
assign irq1_if.local_be    = `IB_TB_LREG_REQ.be;
assign irq1_if.local_wdata = `IB_TB_LREG_REQ.wdata;
assign irq1_if.local_user  = `IB_TB_LREG_REQ.user;
assign irq1_if.local_rdata = `IB_TB_LREG_RSP.rdata;
assign irq1_if.local_err   = `IB_TB_LREG_RSP.err;


`undef IB_TB_CPLX
`undef IB_TB_SHELL
`define IB_TB_CPLX `IB_TB_PAIR.g_core[0].u_core.u_complex
`define IB_TB_SHELL `IB_TB_PAIR.g_core[0].u_core.u_shell
