// ib_local_sub: the core-local subsystem of the complex, on the free-running core clock: the
//   device bridge (ib_dev_bridge: peripheral port, core-local block, AXI device path), the
//   core-local register block (ib_local_regs, one 4 KiB page per unit) and the units behind its
//   pages: interrupt controller (ib_irq_ctrl), machine timer (ib_mtimer), memory attribute
//   regions and exclusive retry limit (ib_mem_attr), fault collector (ib_fault) with the event
//   ports of every detector. The pages of units outside (TCM, trace, lockstep) are selected here
//   and answered through page_rsp inputs; a page with no unit answers an access fault. With
//   ExtTimer (the cluster) there is no timer here: page LPAGE_TIMER has no unit and machine time,
//   MTIP and MSIP come from the ext_* inputs (the cluster register block).
// Latency: that of the units (their chapters); the interrupt lines of the core come from their
//   registers (the NMI from the synchronized input or the collector's request level).
// Handshakes: the core's device port valid/ready with its answer one or more cycles later;
//   peripheral port: a one-cycle request (periph_req_o), a response (periph_rvalid_i) one or
//   more cycles later; the AXI device path valid/ready; the pages answer in the cycle of their
//   request; watchdog configuration write and kick one-cycle pulses, an expiry report one cycle
//   of wdt_err_valid_i.
module ib_local_sub
  import ib_pkg::*;
  import ib_fault_pkg::ib_wdt_cfg_t;
  import ib_fault_pkg::ib_wdt_exp_t;
#(
    parameter  ib_cfg_t     Cfg      = IbCfgDefault,
    parameter  bit          ExtTimer = 1'b0,           // machine timer outside (the cluster)
    localparam int unsigned IrqN     = Cfg.IrqSources
) (
    // Core clock (free-running) and core reset
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Device port of the core
    input  logic                               dev_valid_i,
    input  ib_dev_req_t                        dev_req_i,
    output logic                               dev_ready_o,
    output logic                               dev_rsp_valid_o,
    output ib_dev_rsp_t                        dev_rsp_o,
    // Peripheral port (32-bit, single cycle request, non-posted)
    output logic                               periph_req_o,
    output logic                               periph_we_o,
    output logic           [             31:0] periph_addr_o,
    output logic           [              3:0] periph_be_o,
    output logic           [             31:0] periph_wdata_o,
    input  logic                               periph_rvalid_i,
    input  logic           [             31:0] periph_rdata_i,
    input  logic                               periph_err_i,
    // AXI device path of the data side
    output logic                               axidev_valid_o,
    output ib_dev_req_t                        axidev_req_o,
    input  logic                               axidev_ready_i,
    input  logic                               axidev_rsp_valid_i,
    input  ib_dev_rsp_t                        axidev_rsp_i,
    // Core-local pages of the units outside: selects, the access, their answers
    output logic           [ IbLocalPages-1:0] page_valid_o,
    output ib_reg_req_t                        page_req_o,
    input  ib_reg_rsp_t                        tcm_page_rsp_i,       // LPAGE_TCM
    input  ib_reg_rsp_t                        trace_page_rsp_i,     // LPAGE_TRACE
    input  logic                               ls_page_present_i,    // LPAGE_LS (ib_top_ls)
    input  ib_reg_rsp_t                        ls_page_rsp_i,
    // Interrupts (synchronized by the shell), interrupt lines of the core, machine time, and the
    // core's trap entries and MRET (running-level stack of the interrupt controller)
    input  logic           [         IrqN-1:0] irq_i,
    input  logic                               nmi_i,
    output ib_irq_t                            core_irq_o,
    output logic           [             63:0] mtime_o,
    input  logic           [             63:0] ext_mtime_i,          // ExtTimer: machine time
    input  logic                               ext_mtip_i,           // ... timer interrupt
    input  logic                               ext_msip_i,           // ... software interrupt
    input  logic                               irq_ack_i,
    input  logic           [              6:0] irq_ack_id_i,
    input  logic           [              4:0] irq_ack_cause_i,
    input  logic                               exc_ack_i,
    input  logic                               mret_i,
    // Memory attribute regions and the exclusive retry limit (page LPAGE_MEM)
    output ib_pma_t                            pma_o,
    output logic           [              7:0] excl_retry_o,
    input  logic                               excl_fail_i,          // exclusive write failed
    // Error events of the detectors outside, for the fault collector
    input  logic           [ IbErrTcmDets-1:0] itcm_err_valid_i,
    input  ib_err_event_t  [ IbErrTcmDets-1:0] itcm_err_i,
    input  logic           [ IbErrTcmDets-1:0] dtcm_err_valid_i,
    input  ib_err_event_t  [ IbErrTcmDets-1:0] dtcm_err_i,
    input  logic           [  IbErrIcDets-1:0] ic_err_valid_i,
    input  ib_err_event_t  [  IbErrIcDets-1:0] ic_err_i,
    input  logic           [IbErrAxiIDets-1:0] axi_i_err_valid_i,
    input  ib_err_event_t  [IbErrAxiIDets-1:0] axi_i_err_i,
    input  logic           [  IbErrDcDets-1:0] dc_err_valid_i,
    input  ib_err_event_t  [  IbErrDcDets-1:0] dc_err_i,
    input  logic           [IbErrAxiDDets-1:0] axi_d_err_valid_i,
    input  ib_err_event_t  [IbErrAxiDDets-1:0] axi_d_err_i,
    input  logic                               ls_err_valid_i,       // lockstep mismatch
    input  ib_err_event_t                      ls_err_i,
    // Core state for the retire watchdog and the NMI
    input  ib_retire_t     [              1:0] retire_i,
    input  logic                               fetch_enable_i,
    input  logic                               halted_i,             // debug mode
    input  logic                               wfi_i,                // the core waits in WFI
    input  logic                               nmi_ack_i,            // the core took an NMI
    // Windowed watchdog: core-domain side of the shell's ib_fault_wdt
    output ib_wdt_cfg_t                        wdt_cfg_o,            // configuration registers
    output logic                               wdt_cfg_write_o,
    output logic                               wdt_kick_o,
    input  logic                               wdt_cfg_busy_i,
    input  logic                               wdt_kick_busy_i,
    input  logic                               wdt_err_valid_i,      // expiry report
    input  ib_err_event_t                      wdt_err_i,
    input  ib_wdt_exp_t                        wdt_exp_i,
    // Bus timeout limit of the AXI masters, error injection (targets outside)
    output logic           [             31:0] axi_timeout_limit_o,
    output ib_inject_t                         inject_o,
    input  ib_inject_ack_t                     inject_ack_i,
    // Fault outputs
    output logic                               fault_o,
    output logic                               safe_state_o,
    output logic                               reset_req_o
);

  // ---------------------------------------------------------------------------------------------
  // Device accesses: peripheral port, core-local register block, AXI device path
  // ---------------------------------------------------------------------------------------------
  logic               periph_timeout;
  logic        [31:0] periph_timeout_limit;
  logic               local_valid;
  ib_dev_req_t        local_req;
  ib_dev_rsp_t        local_rsp;

  ib_dev_bridge #(
      .Cfg(Cfg)
  ) u_dev_bridge (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dev_valid_i       (dev_valid_i),
      .dev_req_i         (dev_req_i),
      .dev_ready_o       (dev_ready_o),
      .dev_rsp_valid_o   (dev_rsp_valid_o),
      .dev_rsp_o         (dev_rsp_o),
      .timeout_i         (periph_timeout_limit),
      .timeout_o         (periph_timeout),
      .periph_req_o      (periph_req_o),
      .periph_we_o       (periph_we_o),
      .periph_addr_o     (periph_addr_o),
      .periph_be_o       (periph_be_o),
      .periph_wdata_o    (periph_wdata_o),
      .periph_rvalid_i   (periph_rvalid_i),
      .periph_rdata_i    (periph_rdata_i),
      .periph_err_i      (periph_err_i),
      .local_valid_o     (local_valid),
      .local_req_o       (local_req),
      .local_rsp_i       (local_rsp),
      .axidev_valid_o    (axidev_valid_o),
      .axidev_req_o      (axidev_req_o),
      .axidev_ready_i    (axidev_ready_i),
      .axidev_rsp_valid_i(axidev_rsp_valid_i),
      .axidev_rsp_i      (axidev_rsp_i)
  );

  // Core-local register block: one 4 KiB page per unit (ib_local_page_e). A page with no unit
  // connected answers an access fault.
  logic        [IbLocalPages-1:0] lpage_present;
  logic        [IbLocalPages-1:0] lpage_valid;
  ib_reg_req_t                    lpage_req;
  ib_reg_rsp_t [IbLocalPages-1:0] lpage_rsp;
  ib_reg_rsp_t                    irq_page_rsp;  // interrupt controller page
  ib_reg_rsp_t                    tmr_page_rsp;  // machine timer page
  ib_reg_rsp_t                    fault_page_rsp;
  ib_reg_rsp_t                    mem_page_rsp;  // memory attributes, exclusive retry limit

  ib_local_regs #(
      .Cfg(Cfg)
  ) u_local_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (local_valid),
      .req_i         (local_req),
      .rsp_o         (local_rsp),
      .page_present_i(lpage_present),
      .page_valid_o  (lpage_valid),
      .page_req_o    (lpage_req),
      .page_rsp_i    (lpage_rsp)
  );

  // Pages of units not built yet.
  always_comb begin
    lpage_present              = '0;
    lpage_rsp                  = '0;
    lpage_present[LPAGE_IRQ]   = 1'b1;
    lpage_rsp[LPAGE_IRQ]       = irq_page_rsp;
    lpage_present[LPAGE_TIMER] = !ExtTimer;
    lpage_rsp[LPAGE_TIMER]     = tmr_page_rsp;
    lpage_present[LPAGE_TCM]   = 1'b1;
    lpage_rsp[LPAGE_TCM]       = tcm_page_rsp_i;
    lpage_present[LPAGE_FAULT] = 1'b1;
    lpage_rsp[LPAGE_FAULT]     = fault_page_rsp;
    lpage_present[LPAGE_TRACE] = 1'b1;
    lpage_rsp[LPAGE_TRACE]     = trace_page_rsp_i;
    lpage_present[LPAGE_MEM]   = 1'b1;
    lpage_rsp[LPAGE_MEM]       = mem_page_rsp;
    lpage_present[LPAGE_LS]    = ls_page_present_i;
    lpage_rsp[LPAGE_LS]        = ls_page_rsp_i;
  end

  assign page_valid_o = lpage_valid;
  assign page_req_o   = lpage_req;

  // Memory attribute regions and the exclusive retry limit (page LPAGE_MEM).
  ib_mem_attr #(
      .Cfg(Cfg)
  ) u_mem_attr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_valid_i (lpage_valid[LPAGE_MEM]),
      .reg_req_i   (lpage_req),
      .reg_rsp_o   (mem_page_rsp),
      .pma_o       (pma_o),
      .excl_retry_o(excl_retry_o),
      .excl_fail_i (excl_fail_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Interrupt controller (page LPAGE_IRQ) and machine timer (page LPAGE_TIMER)
  // ---------------------------------------------------------------------------------------------
  logic       irq_meip;
  logic [6:0] irq_ext_id;
  logic       tmr_mtip;
  logic       tmr_msip;
  // The NMI input is synchronized by the shell (level, held by its source until the handler
  // clears the cause). The fault collector's request is a level held until the handler clears
  // its cause in the collector.
  logic       fault_nmi;

  ib_irq_ctrl #(
      .Cfg(Cfg)
  ) u_irq_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .irq_i          (irq_i),
      .reg_valid_i    (lpage_valid[LPAGE_IRQ]),
      .reg_req_i      (lpage_req),
      .reg_rsp_o      (irq_page_rsp),
      .irq_ack_i      (irq_ack_i),
      .irq_ack_id_i   (irq_ack_id_i),
      .irq_ack_cause_i(irq_ack_cause_i),
      .exc_ack_i      (exc_ack_i),
      .mret_i         (mret_i),
      .meip_o         (irq_meip),
      .ext_id_o       (irq_ext_id)
  );

  if (!ExtTimer) begin : g_timer
    ib_mtimer #(
        .Cfg(Cfg)
    ) u_mtimer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .reg_valid_i(lpage_valid[LPAGE_TIMER]),
        .reg_req_i  (lpage_req),
        .reg_rsp_o  (tmr_page_rsp),
        .mtime_o    (mtime_o),
        .mtip_o     (tmr_mtip),
        .msip_o     (tmr_msip)
    );

    logic unused_ext_timer;
    assign unused_ext_timer = ^{ext_mtime_i, ext_mtip_i, ext_msip_i};
  end else begin : g_ext_timer
    // The cluster's timer: its mtime is a register, MTIP and MSIP come from registers.
    assign mtime_o      = ext_mtime_i;
    assign tmr_mtip     = ext_mtip_i;
    assign tmr_msip     = ext_msip_i;
    assign tmr_page_rsp = '0;
  end

  always_comb begin
    core_irq_o        = '0;
    core_irq_o.meip   = irq_meip;
    core_irq_o.ext_id = irq_ext_id;
    core_irq_o.mtip   = tmr_mtip;
    core_irq_o.msip   = tmr_msip;
    core_irq_o.nmi    = nmi_i || fault_nmi;
  end

  // ---------------------------------------------------------------------------------------------
  // Fault collector: error logs, bus timeout limits, retire watchdog, windowed watchdog
  // registers (its crossing and counter are in the shell), injection
  // ---------------------------------------------------------------------------------------------
  logic          [ib_fault_pkg::FltPorts-1:0] fault_err_valid;
  ib_err_event_t [ib_fault_pkg::FltPorts-1:0] fault_err;
  logic          [                       1:0] retire_insn;
  logic          [                      31:0] retire_pc;

  // Event ports, one per detector (ib_fault_pkg port table). The AXI slave's errors are TCM
  // events with requester EREQ_AXI. The watchdog entries are the collector's own.
  localparam int unsigned FpItcm = ib_fault_pkg::FltPortItcm;
  localparam int unsigned FpDtcm = ib_fault_pkg::FltPortDtcm;
  localparam int unsigned FpIc = ib_fault_pkg::FltPortIcache;
  localparam int unsigned FpDc = ib_fault_pkg::FltPortDcache;
  localparam int unsigned FpAxiI = ib_fault_pkg::FltPortAxiI;
  localparam int unsigned FpAxiD = ib_fault_pkg::FltPortAxiD;
  localparam int unsigned FpPer = ib_fault_pkg::FltPortPeriph;

  always_comb begin
    fault_err_valid                          = '0;
    fault_err                                = '0;
    fault_err_valid[FpItcm+:IbErrTcmDets]    = itcm_err_valid_i;
    fault_err[FpItcm+:IbErrTcmDets]          = itcm_err_i;
    fault_err_valid[FpDtcm+:IbErrTcmDets]    = dtcm_err_valid_i;
    fault_err[FpDtcm+:IbErrTcmDets]          = dtcm_err_i;
    fault_err_valid[FpIc+:IbErrIcDets]       = ic_err_valid_i;
    fault_err[FpIc+:IbErrIcDets]             = ic_err_i;
    fault_err_valid[FpAxiI+:IbErrAxiIDets]   = axi_i_err_valid_i;
    fault_err[FpAxiI+:IbErrAxiIDets]         = axi_i_err_i;
    fault_err_valid[FpDc+:IbErrDcDets]       = dc_err_valid_i;
    fault_err[FpDc+:IbErrDcDets]             = dc_err_i;
    fault_err_valid[FpAxiD+:IbErrAxiDDets]   = axi_d_err_valid_i;
    fault_err[FpAxiD+:IbErrAxiDDets]         = axi_d_err_i;
    // Peripheral-port timeout: the bridge holds the access's address while it waits.
    fault_err_valid[FpPer]                   = periph_timeout;
    fault_err[FpPer].src                     = ESRC_PERIPH;
    fault_err[FpPer].kind                    = EKIND_TIMEOUT;
    fault_err[FpPer].cls                     = ECLS_UNCORRECTED;
    fault_err[FpPer].requester               = EREQ_CORE_A;
    fault_err[FpPer].addr                    = periph_addr_o;
    // Lockstep mismatch (ib_top_ls): a fatal event of the lockstep unit.
    fault_err_valid[ib_fault_pkg::FltPortLs] = ls_err_valid_i;
    fault_err[ib_fault_pkg::FltPortLs]       = ls_err_i;
  end

  // Retirement for the retire watchdog: instructions only (a trap loop is no progress).
  assign retire_insn[0] = (retire_i[0].kind == RET_INSN);
  assign retire_insn[1] = (retire_i[1].kind == RET_INSN);
  assign retire_pc      = retire_insn[1] ? retire_i[1].pc : retire_i[0].pc;

  ib_fault #(
      .Cfg(Cfg)
  ) u_fault (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .err_valid_i           (fault_err_valid),
      .err_i                 (fault_err),
      .retire_valid_i        (retire_insn),
      .retire_pc_i           (retire_pc),
      .fetch_enable_i        (fetch_enable_i),
      .halted_i              (halted_i),
      .wfi_i                 (wfi_i),
      .nmi_ack_i             (nmi_ack_i),
      .wdt_cfg_o             (wdt_cfg_o),
      .wdt_cfg_write_o       (wdt_cfg_write_o),
      .wdt_kick_o            (wdt_kick_o),
      .wdt_cfg_busy_i        (wdt_cfg_busy_i),
      .wdt_kick_busy_i       (wdt_kick_busy_i),
      .wdt_err_valid_i       (wdt_err_valid_i),
      .wdt_err_i             (wdt_err_i),
      .wdt_exp_i             (wdt_exp_i),
      .reg_valid_i           (lpage_valid[LPAGE_FAULT]),
      .reg_req_i             (lpage_req),
      .reg_rsp_o             (fault_page_rsp),
      .axi_timeout_limit_o   (axi_timeout_limit_o),
      .periph_timeout_limit_o(periph_timeout_limit),
      .inject_o              (inject_o),
      .inject_ack_i          (inject_ack_i),
      .nmi_o                 (fault_nmi),
      .fault_o               (fault_o),
      .safe_state_o          (safe_state_o),
      .reset_req_o           (reset_req_o)
  );

  // Retirement fields the fault collector does not read.
  logic unused_retire;
  assign unused_retire = ^retire_i;

endmodule : ib_local_sub
