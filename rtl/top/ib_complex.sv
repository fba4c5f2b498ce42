// ib_complex: the core complex of ib_top, all on the core clock.
// Function: the CPU (ib_cpu: core, TCM subsystem, I-cache and AXI4 instruction master, D-cache
//   and AXI4 data master), the core-local subsystem (ib_local_sub: device bridge with the
//   peripheral port, core-local register block, interrupt controller and machine timer, memory
//   attribute regions, fault collector) and the debug subsystem (ib_dbg_sub: debug registers,
//   instruction trace), with the AXI4 pins of the data master and the slave as channel structs.
//   Every input is synchronous to clk_i: the shell (ib_top) releases the resets, synchronizes
//   irq_i, nmi_i and fetch_enable_i, and holds the debug APB domain with its crossing and the
//   windowed watchdog (ib_fault_wdt); the complex sees their core-domain ends.
// Latency: that of ib_top less the shell's synchronizers (two core cycles on irq, nmi, fetch
//   enable and resets).
// Handshakes: AXI4 valid/ready on every channel; peripheral port: a one-cycle request
//   (periph_req_o), a response (periph_rvalid_i) one or more cycles later; debug register access
//   dbg_req_valid_i/dbg_req_ready_o and dbg_rsp_valid_o/dbg_rsp_ready_i (the core-side ends of
//   the shell's ib_cdc_handshake cells); watchdog configuration write and kick are one-cycle
//   pulses, an expiry report one cycle of wdt_err_valid_i.
// Cluster variant (InCluster, ib_cluster): the I-side and D-side L1 have their coherent
//   channels as ports (ic_coh_*, dc_coh_*) instead of the AXI4 masters, which are driven
//   inactive; machine time, MTIP and MSIP come from the cluster (cl_mtime_i, cl_mtip_i,
//   cl_msip_i; no timer page); cl_halt_req_i (a halt group) is ORed into the debug unit's halt
//   request and cl_halted_o is the debug-mode state. ib_top and ib_top_ls tie these ports off.
// Combinational paths from inputs to outputs: those of the units (their chapters give them);
//   the glue logic here adds none.
`include "ib_axi_typedef.svh"
`include "ib_coh_typedef.svh"

module ib_complex
  import ib_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_abs_pkg::*;
  import ib_dbg_trig_pkg::*;
  import ib_fault_pkg::ib_wdt_cfg_t;
  import ib_fault_pkg::ib_wdt_exp_t;
#(
    parameter  ib_cfg_t     Cfg        = IbCfgDefault,
    // The cluster variant: coherent L1 ports, the cluster's timer, halt groups
    parameter  bit          InCluster  = 1'b0,
    // Coherent channel payloads (ib_coh_typedef.svh): requester IDs Cfg.AxiIdWidth, snoop IDs
    // of any width, data Cfg.AxiDataWidth
    parameter  type         coh_req_t  = `IB_COH_REQ_T(Cfg.AxiIdWidth),
    parameter  type         coh_wdat_t = `IB_COH_WDAT_T(Cfg.AxiDataWidth),
    parameter  type         coh_rsp_t  = `IB_COH_RSP_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    parameter  type         coh_snp_t  = `IB_COH_SNP_T(4),
    parameter  type         coh_srsp_t = `IB_COH_SRSP_T(4, Cfg.AxiDataWidth),
    parameter  type         coh_ack_t  = `IB_COH_ACK_T(Cfg.AxiIdWidth),
    localparam int unsigned AxiDw      = Cfg.AxiDataWidth,
    localparam int unsigned AxiIw      = Cfg.AxiIdWidth,
    localparam int unsigned AxiSw      = AxiDw / 8,
    localparam int unsigned IrqN       = Cfg.IrqSources
) (
    // Core clock and resets, both released synchronously to clk_i by the shell
    input  logic                      clk_i,
    input  logic                      rst_core_ni,          // core reset
    input  logic                      rst_dbg_core_ni,      // debug reset (debug registers)
    // Static configuration; fetch enable synchronized by the shell
    input  logic          [     31:0] hart_id_i,
    input  logic          [     31:0] boot_addr_i,
    input  logic                      fetch_enable_sync_i,
    // AXI4 instruction master (read only)
    output logic          [AxiIw-1:0] m_axi_i_arid_o,
    output logic          [     31:0] m_axi_i_araddr_o,
    output logic          [      7:0] m_axi_i_arlen_o,
    output logic          [      2:0] m_axi_i_arsize_o,
    output logic          [      1:0] m_axi_i_arburst_o,
    output logic                      m_axi_i_arlock_o,
    output logic          [      3:0] m_axi_i_arcache_o,
    output logic          [      2:0] m_axi_i_arprot_o,
    output logic          [      3:0] m_axi_i_arqos_o,
    output logic                      m_axi_i_arvalid_o,
    input  logic                      m_axi_i_arready_i,
    input  logic          [AxiIw-1:0] m_axi_i_rid_i,
    input  logic          [AxiDw-1:0] m_axi_i_rdata_i,
    input  logic          [      1:0] m_axi_i_rresp_i,
    input  logic                      m_axi_i_rlast_i,
    input  logic                      m_axi_i_rvalid_i,
    output logic                      m_axi_i_rready_o,
    // AXI4 data master
    output logic          [AxiIw-1:0] m_axi_d_awid_o,
    output logic          [     31:0] m_axi_d_awaddr_o,
    output logic          [      7:0] m_axi_d_awlen_o,
    output logic          [      2:0] m_axi_d_awsize_o,
    output logic          [      1:0] m_axi_d_awburst_o,
    output logic                      m_axi_d_awlock_o,
    output logic          [      3:0] m_axi_d_awcache_o,
    output logic          [      2:0] m_axi_d_awprot_o,
    output logic          [      3:0] m_axi_d_awqos_o,
    output logic                      m_axi_d_awvalid_o,
    input  logic                      m_axi_d_awready_i,
    output logic          [AxiDw-1:0] m_axi_d_wdata_o,
    output logic          [AxiSw-1:0] m_axi_d_wstrb_o,
    output logic                      m_axi_d_wlast_o,
    output logic                      m_axi_d_wvalid_o,
    input  logic                      m_axi_d_wready_i,
    input  logic          [AxiIw-1:0] m_axi_d_bid_i,
    input  logic          [      1:0] m_axi_d_bresp_i,
    input  logic                      m_axi_d_bvalid_i,
    output logic                      m_axi_d_bready_o,
    output logic          [AxiIw-1:0] m_axi_d_arid_o,
    output logic          [     31:0] m_axi_d_araddr_o,
    output logic          [      7:0] m_axi_d_arlen_o,
    output logic          [      2:0] m_axi_d_arsize_o,
    output logic          [      1:0] m_axi_d_arburst_o,
    output logic                      m_axi_d_arlock_o,
    output logic          [      3:0] m_axi_d_arcache_o,
    output logic          [      2:0] m_axi_d_arprot_o,
    output logic          [      3:0] m_axi_d_arqos_o,
    output logic                      m_axi_d_arvalid_o,
    input  logic                      m_axi_d_arready_i,
    input  logic          [AxiIw-1:0] m_axi_d_rid_i,
    input  logic          [AxiDw-1:0] m_axi_d_rdata_i,
    input  logic          [      1:0] m_axi_d_rresp_i,
    input  logic                      m_axi_d_rlast_i,
    input  logic                      m_axi_d_rvalid_i,
    output logic                      m_axi_d_rready_o,
    // Coherent L1 ports (InCluster; doc/coherence.rst): I-side request and response, D-side
    // request, request data, response, snoop, snoop response, completion acknowledge
    output logic                      ic_coh_req_valid_o,
    output coh_req_t                  ic_coh_req_o,
    input  logic                      ic_coh_req_ready_i,
    input  logic                      ic_coh_rsp_valid_i,
    input  coh_rsp_t                  ic_coh_rsp_i,
    output logic                      ic_coh_rsp_ready_o,
    output logic                      dc_coh_req_valid_o,
    output coh_req_t                  dc_coh_req_o,
    input  logic                      dc_coh_req_ready_i,
    output logic                      dc_coh_wdat_valid_o,
    output coh_wdat_t                 dc_coh_wdat_o,
    input  logic                      dc_coh_wdat_ready_i,
    input  logic                      dc_coh_rsp_valid_i,
    input  coh_rsp_t                  dc_coh_rsp_i,
    output logic                      dc_coh_rsp_ready_o,
    input  logic                      dc_coh_snp_valid_i,
    input  coh_snp_t                  dc_coh_snp_i,
    output logic                      dc_coh_snp_ready_o,
    output logic                      dc_coh_srsp_valid_o,
    output coh_srsp_t                 dc_coh_srsp_o,
    input  logic                      dc_coh_srsp_ready_i,
    output logic                      dc_coh_ack_valid_o,
    output coh_ack_t                  dc_coh_ack_o,
    input  logic                      dc_coh_ack_ready_i,
    // AXI4 slave into ITCM and DTCM
    input  logic          [AxiIw-1:0] s_axi_awid_i,
    input  logic          [     31:0] s_axi_awaddr_i,
    input  logic          [      7:0] s_axi_awlen_i,
    input  logic          [      2:0] s_axi_awsize_i,
    input  logic          [      1:0] s_axi_awburst_i,
    input  logic                      s_axi_awlock_i,
    input  logic          [      3:0] s_axi_awcache_i,
    input  logic          [      2:0] s_axi_awprot_i,
    input  logic          [      3:0] s_axi_awqos_i,
    input  logic                      s_axi_awvalid_i,
    output logic                      s_axi_awready_o,
    input  logic          [AxiDw-1:0] s_axi_wdata_i,
    input  logic          [AxiSw-1:0] s_axi_wstrb_i,
    input  logic                      s_axi_wlast_i,
    input  logic                      s_axi_wvalid_i,
    output logic                      s_axi_wready_o,
    output logic          [AxiIw-1:0] s_axi_bid_o,
    output logic          [      1:0] s_axi_bresp_o,
    output logic                      s_axi_bvalid_o,
    input  logic                      s_axi_bready_i,
    input  logic          [AxiIw-1:0] s_axi_arid_i,
    input  logic          [     31:0] s_axi_araddr_i,
    input  logic          [      7:0] s_axi_arlen_i,
    input  logic          [      2:0] s_axi_arsize_i,
    input  logic          [      1:0] s_axi_arburst_i,
    input  logic                      s_axi_arlock_i,
    input  logic          [      3:0] s_axi_arcache_i,
    input  logic          [      2:0] s_axi_arprot_i,
    input  logic          [      3:0] s_axi_arqos_i,
    input  logic                      s_axi_arvalid_i,
    output logic                      s_axi_arready_o,
    output logic          [AxiIw-1:0] s_axi_rid_o,
    output logic          [AxiDw-1:0] s_axi_rdata_o,
    output logic          [      1:0] s_axi_rresp_o,
    output logic                      s_axi_rlast_o,
    output logic                      s_axi_rvalid_o,
    input  logic                      s_axi_rready_i,
    // Peripheral port (32-bit, single cycle request, non-posted)
    output logic                      periph_req_o,
    output logic                      periph_we_o,
    output logic          [     31:0] periph_addr_o,
    output logic          [      3:0] periph_be_o,
    output logic          [     31:0] periph_wdata_o,
    input  logic                      periph_rvalid_i,
    input  logic          [     31:0] periph_rdata_i,
    input  logic                      periph_err_i,
    // Interrupts and NMI, synchronized by the shell
    input  logic          [ IrqN-1:0] irq_sync_i,
    input  logic                      nmi_sync_i,
    // Debug register access: core-side ends of the shell's APB crossing
    input  logic                      dbg_req_valid_i,
    input  ib_dbg_req_t               dbg_req_i,
    output logic                      dbg_req_ready_o,
    output logic                      dbg_rsp_valid_o,
    output ib_dbg_rsp_t               dbg_rsp_o,
    input  logic                      dbg_rsp_ready_i,
    output logic                      dbg_core_up_o,        // core domain out of reset (register)
    // Windowed watchdog: core-domain side of the shell's ib_fault_wdt
    output ib_wdt_cfg_t               wdt_cfg_o,            // configuration registers
    output logic                      wdt_cfg_write_o,
    output logic                      wdt_kick_o,
    input  logic                      wdt_cfg_busy_i,
    input  logic                      wdt_kick_busy_i,
    input  logic                      wdt_err_valid_i,      // expiry report
    input  ib_err_event_t             wdt_err_i,
    input  ib_wdt_exp_t               wdt_exp_i,
    // Cluster (InCluster): machine time, timer and software interrupt of the cluster register
    // block; halt-group request and the debug-mode state
    input  logic          [     63:0] cl_mtime_i,
    input  logic                      cl_mtip_i,
    input  logic                      cl_msip_i,
    input  logic                      cl_halt_req_i,
    output logic                      cl_halted_o,
    // Fault outputs
    output logic                      fault_o,
    output logic                      safe_state_o,
    output logic                      reset_req_o,
    // Lockstep (ib_top_ls; tied off in ib_top): the lockstep page of the core-local block, the
    // lockstep unit's fatal event, and the compare taps of the retirement port and of the
    // interrupt controller's acknowledges
    input  logic                      ls_page_present_i,
    output logic                      ls_page_valid_o,
    output ib_reg_req_t               ls_page_req_o,
    input  ib_reg_rsp_t               ls_page_rsp_i,
    input  logic                      ls_err_valid_i,
    input  ib_err_event_t             ls_err_i,
    output ib_retire_t    [      1:0] retire_o,
    // FP completion records of the core (zero without HasFpu; the trace unit ignores them)
    output ib_fp_done_t               fp_done_o,
    output logic                      irq_ack_o,
    output logic          [      6:0] irq_ack_id_o,
    output logic          [      4:0] irq_ack_cause_o,
    output logic                      nmi_ack_o,
    output logic                      exc_ack_o,
    output logic                      mret_o
);

  // ---------------------------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------------------------
  `IB_AXI_TYPEDEF_AX(axi_ax_t, AxiIw)
  `IB_AXI_TYPEDEF_W(axi_w_t, AxiDw)
  `IB_AXI_TYPEDEF_B(axi_b_t, AxiIw)
  `IB_AXI_TYPEDEF_R(axi_r_t, AxiIw, AxiDw)

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------
  if (AxiDw != 32 && AxiDw != 64) begin : g_chk_axi_dw
    $error("ib_complex: AxiDataWidth must be 32 or 64");
  end
  if (AxiIw != 4) begin : g_chk_axi_iw
    $error("ib_complex: AxiIdWidth must be 4");
  end
  if (IrqN < 1 || IrqN > 64) begin : g_chk_irq
    $error("ib_complex: IrqSources must be 1..64");
  end

  // ---------------------------------------------------------------------------------------------
  // Resets and synchronized inputs from the shell
  // ---------------------------------------------------------------------------------------------
  logic rst_core_n;
  logic rst_dbg_core_n;  // debug reset released in the core clock domain
  logic fetch_enable_sync;

  assign rst_core_n        = rst_core_ni;
  assign rst_dbg_core_n    = rst_dbg_core_ni;
  assign fetch_enable_sync = fetch_enable_sync_i;

  // ---------------------------------------------------------------------------------------------
  // AXI4 slave port into the TCMs and AXI4 data master: channel structs of the pins
  // ---------------------------------------------------------------------------------------------
  axi_ax_t s_aw;
  axi_w_t  s_w;
  axi_b_t  s_b;
  axi_ax_t s_ar;
  axi_r_t  s_r;
  axi_ax_t d_aw;
  axi_w_t  d_w;
  axi_b_t  d_b;
  axi_ax_t d_ar;
  axi_r_t  d_r;

  always_comb begin
    s_aw.id    = s_axi_awid_i;
    s_aw.addr  = s_axi_awaddr_i;
    s_aw.len   = s_axi_awlen_i;
    s_aw.size  = s_axi_awsize_i;
    s_aw.burst = s_axi_awburst_i;
    s_aw.lock  = s_axi_awlock_i;
    s_aw.cache = s_axi_awcache_i;
    s_aw.prot  = s_axi_awprot_i;
    s_aw.qos   = s_axi_awqos_i;
    s_w.data   = s_axi_wdata_i;
    s_w.strb   = s_axi_wstrb_i;
    s_w.last   = s_axi_wlast_i;
    s_ar.id    = s_axi_arid_i;
    s_ar.addr  = s_axi_araddr_i;
    s_ar.len   = s_axi_arlen_i;
    s_ar.size  = s_axi_arsize_i;
    s_ar.burst = s_axi_arburst_i;
    s_ar.lock  = s_axi_arlock_i;
    s_ar.cache = s_axi_arcache_i;
    s_ar.prot  = s_axi_arprot_i;
    s_ar.qos   = s_axi_arqos_i;
  end

  assign s_axi_bid_o   = s_b.id;
  assign s_axi_bresp_o = s_b.resp;
  assign s_axi_rid_o   = s_r.id;
  assign s_axi_rdata_o = s_r.data;
  assign s_axi_rresp_o = s_r.resp;
  assign s_axi_rlast_o = s_r.last;

  always_comb begin
    d_b.id   = m_axi_d_bid_i;
    d_b.resp = m_axi_d_bresp_i;
    d_r.id   = m_axi_d_rid_i;
    d_r.data = m_axi_d_rdata_i;
    d_r.resp = m_axi_d_rresp_i;
    d_r.last = m_axi_d_rlast_i;
  end

  assign m_axi_d_awid_o    = d_aw.id;
  assign m_axi_d_awaddr_o  = d_aw.addr;
  assign m_axi_d_awlen_o   = d_aw.len;
  assign m_axi_d_awsize_o  = d_aw.size;
  assign m_axi_d_awburst_o = d_aw.burst;
  assign m_axi_d_awlock_o  = d_aw.lock;
  assign m_axi_d_awcache_o = d_aw.cache;
  assign m_axi_d_awprot_o  = d_aw.prot;
  assign m_axi_d_awqos_o   = d_aw.qos;
  assign m_axi_d_wdata_o   = d_w.data;
  assign m_axi_d_wstrb_o   = d_w.strb;
  assign m_axi_d_wlast_o   = d_w.last;
  assign m_axi_d_arid_o    = d_ar.id;
  assign m_axi_d_araddr_o  = d_ar.addr;
  assign m_axi_d_arlen_o   = d_ar.len;
  assign m_axi_d_arsize_o  = d_ar.size;
  assign m_axi_d_arburst_o = d_ar.burst;
  assign m_axi_d_arlock_o  = d_ar.lock;
  assign m_axi_d_arcache_o = d_ar.cache;
  assign m_axi_d_arprot_o  = d_ar.prot;
  assign m_axi_d_arqos_o   = d_ar.qos;

  // ---------------------------------------------------------------------------------------------
  // Nets between the subsystems
  // ---------------------------------------------------------------------------------------------
  // Core device port (device bridge) and the bridge's AXI device accesses (data side)
  logic                               dev_valid;
  ib_dev_req_t                        dev_req;
  logic                               dev_ready;
  logic                               dev_rsp_valid;
  ib_dev_rsp_t                        dev_rsp;
  logic                               axidev_valid;
  ib_dev_req_t                        axidev_req;
  logic                               axidev_ready;
  logic                               axidev_rsp_valid;
  ib_dev_rsp_t                        axidev_rsp;
  // Interrupt lines and machine time; the core's retirement, trap entries and MRET
  ib_irq_t                            core_irq;
  logic           [             63:0] mtime;
  ib_retire_t     [              1:0] retire;
  ib_fp_done_t                        fp_done;
  logic                               irq_ack;
  logic           [              6:0] irq_ack_id;
  logic           [              4:0] irq_ack_cause;
  logic                               nmi_ack;
  logic                               core_mret;
  logic                               exc_ack;
  logic                               core_wfi;  // the core waits in WFI (retire watchdog)
  logic                               core_halted;  // debug mode (retire watchdog)
  // Run-control debug: control levels, debug-mode state, abstract command, triggers
  ib_dbg_ctrl_t                       dbg_ctrl;
  ib_dbg_sts_t                        dbg_sts;
  ib_abs_cmd_t                        dbg_abs_cmd;
  ib_abs_rsp_t                        dbg_abs_rsp;
  ib_trig_cfg_t                       dbg_trig_cfg;  // trigger registers -> core
  ib_trig_hit_t                       dbg_trig_fire;  // fired triggers, core -> HIT bits
  // Memory attribute regions, exclusive retry limit and failures
  ib_pma_t                            pma;
  logic           [              7:0] excl_retry;
  logic                               excl_fail;
  // Core-local pages: selects, the access, the answers of the units outside ib_local_sub
  logic           [ IbLocalPages-1:0] lpage_valid;
  ib_reg_req_t                        lpage_req;
  ib_reg_rsp_t                        tcm_page_rsp;
  ib_reg_rsp_t                        trace_page_rsp;
  // Error events of the TCMs, the I-cache and instruction master, the D-cache and data master;
  // bus timeout limit; error injection and its acknowledges
  logic           [ IbErrTcmDets-1:0] itcm_err_valid;
  ib_err_event_t  [ IbErrTcmDets-1:0] itcm_err;
  logic           [ IbErrTcmDets-1:0] dtcm_err_valid;
  ib_err_event_t  [ IbErrTcmDets-1:0] dtcm_err;
  logic           [  IbErrIcDets-1:0] ic_err_valid;
  ib_err_event_t  [  IbErrIcDets-1:0] ic_err;
  logic           [IbErrAxiIDets-1:0] axi_i_err_valid;
  ib_err_event_t  [IbErrAxiIDets-1:0] axi_i_err;
  logic           [  IbErrDcDets-1:0] dc_err_valid;
  ib_err_event_t  [  IbErrDcDets-1:0] dc_err;
  logic           [IbErrAxiDDets-1:0] axi_d_err_valid;
  ib_err_event_t  [IbErrAxiDDets-1:0] axi_d_err;
  logic           [             31:0] axi_timeout_limit;
  ib_inject_t                         inject;
  ib_inject_ack_t                     inject_ack;

  // The core is in debug mode (pauses the retire watchdog of the fault collector).
  assign core_halted = dbg_sts.halted;
  assign cl_halted_o = InCluster ? dbg_sts.halted : 1'b0;

  // Run control of the core: the debug unit's, with the cluster's halt-group request added (a
  // level held by the cluster until the core is halted; cause halt request unless the unit
  // requests a halt of its own).
  ib_dbg_ctrl_t core_dbg_ctrl;

  if (InCluster) begin : g_halt_grp
    always_comb begin
      core_dbg_ctrl = dbg_ctrl;
      if (cl_halt_req_i && !dbg_ctrl.halt_req) begin
        core_dbg_ctrl.halt_req   = 1'b1;
        core_dbg_ctrl.halt_cause = DBG_CAUSE_HALTREQ;
      end
    end
  end else begin : g_no_halt_grp
    assign core_dbg_ctrl = dbg_ctrl;

    logic unused_cl;
    assign unused_cl = ^{cl_mtime_i, cl_mtip_i, cl_msip_i, cl_halt_req_i};
  end

  // ---------------------------------------------------------------------------------------------
  // CPU: core, TCM subsystem, instruction side, data side
  // ---------------------------------------------------------------------------------------------
  ib_cpu #(
      .Cfg       (Cfg),
      .ax_chan_t (axi_ax_t),
      .w_chan_t  (axi_w_t),
      .b_chan_t  (axi_b_t),
      .r_chan_t  (axi_r_t),
      .CohPorts  (InCluster),
      .coh_req_t (coh_req_t),
      .coh_wdat_t(coh_wdat_t),
      .coh_rsp_t (coh_rsp_t),
      .coh_snp_t (coh_snp_t),
      .coh_srsp_t(coh_srsp_t),
      .coh_ack_t (coh_ack_t)
  ) u_cpu (
      .clk_i              (clk_i),
      .rst_ni             (rst_core_n),
      .hart_id_i          (hart_id_i),
      .boot_addr_i        (boot_addr_i),
      .fetch_enable_i     (fetch_enable_sync),
      .m_axi_i_arid_o     (m_axi_i_arid_o),
      .m_axi_i_araddr_o   (m_axi_i_araddr_o),
      .m_axi_i_arlen_o    (m_axi_i_arlen_o),
      .m_axi_i_arsize_o   (m_axi_i_arsize_o),
      .m_axi_i_arburst_o  (m_axi_i_arburst_o),
      .m_axi_i_arlock_o   (m_axi_i_arlock_o),
      .m_axi_i_arcache_o  (m_axi_i_arcache_o),
      .m_axi_i_arprot_o   (m_axi_i_arprot_o),
      .m_axi_i_arqos_o    (m_axi_i_arqos_o),
      .m_axi_i_arvalid_o  (m_axi_i_arvalid_o),
      .m_axi_i_arready_i  (m_axi_i_arready_i),
      .m_axi_i_rid_i      (m_axi_i_rid_i),
      .m_axi_i_rdata_i    (m_axi_i_rdata_i),
      .m_axi_i_rresp_i    (m_axi_i_rresp_i),
      .m_axi_i_rlast_i    (m_axi_i_rlast_i),
      .m_axi_i_rvalid_i   (m_axi_i_rvalid_i),
      .m_axi_i_rready_o   (m_axi_i_rready_o),
      .d_aw_valid_o       (m_axi_d_awvalid_o),
      .d_aw_o             (d_aw),
      .d_aw_ready_i       (m_axi_d_awready_i),
      .d_w_valid_o        (m_axi_d_wvalid_o),
      .d_w_o              (d_w),
      .d_w_ready_i        (m_axi_d_wready_i),
      .d_b_valid_i        (m_axi_d_bvalid_i),
      .d_b_i              (d_b),
      .d_b_ready_o        (m_axi_d_bready_o),
      .d_ar_valid_o       (m_axi_d_arvalid_o),
      .d_ar_o             (d_ar),
      .d_ar_ready_i       (m_axi_d_arready_i),
      .d_r_valid_i        (m_axi_d_rvalid_i),
      .d_r_i              (d_r),
      .d_r_ready_o        (m_axi_d_rready_o),
      .ic_coh_req_valid_o (ic_coh_req_valid_o),
      .ic_coh_req_o       (ic_coh_req_o),
      .ic_coh_req_ready_i (ic_coh_req_ready_i),
      .ic_coh_rsp_valid_i (ic_coh_rsp_valid_i),
      .ic_coh_rsp_i       (ic_coh_rsp_i),
      .ic_coh_rsp_ready_o (ic_coh_rsp_ready_o),
      .dc_coh_req_valid_o (dc_coh_req_valid_o),
      .dc_coh_req_o       (dc_coh_req_o),
      .dc_coh_req_ready_i (dc_coh_req_ready_i),
      .dc_coh_wdat_valid_o(dc_coh_wdat_valid_o),
      .dc_coh_wdat_o      (dc_coh_wdat_o),
      .dc_coh_wdat_ready_i(dc_coh_wdat_ready_i),
      .dc_coh_rsp_valid_i (dc_coh_rsp_valid_i),
      .dc_coh_rsp_i       (dc_coh_rsp_i),
      .dc_coh_rsp_ready_o (dc_coh_rsp_ready_o),
      .dc_coh_snp_valid_i (dc_coh_snp_valid_i),
      .dc_coh_snp_i       (dc_coh_snp_i),
      .dc_coh_snp_ready_o (dc_coh_snp_ready_o),
      .dc_coh_srsp_valid_o(dc_coh_srsp_valid_o),
      .dc_coh_srsp_o      (dc_coh_srsp_o),
      .dc_coh_srsp_ready_i(dc_coh_srsp_ready_i),
      .dc_coh_ack_valid_o (dc_coh_ack_valid_o),
      .dc_coh_ack_o       (dc_coh_ack_o),
      .dc_coh_ack_ready_i (dc_coh_ack_ready_i),
      .s_aw_valid_i       (s_axi_awvalid_i),
      .s_aw_i             (s_aw),
      .s_aw_ready_o       (s_axi_awready_o),
      .s_w_valid_i        (s_axi_wvalid_i),
      .s_w_i              (s_w),
      .s_w_ready_o        (s_axi_wready_o),
      .s_b_valid_o        (s_axi_bvalid_o),
      .s_b_o              (s_b),
      .s_b_ready_i        (s_axi_bready_i),
      .s_ar_valid_i       (s_axi_arvalid_i),
      .s_ar_i             (s_ar),
      .s_ar_ready_o       (s_axi_arready_o),
      .s_r_valid_o        (s_axi_rvalid_o),
      .s_r_o              (s_r),
      .s_r_ready_i        (s_axi_rready_i),
      .dev_valid_o        (dev_valid),
      .dev_req_o          (dev_req),
      .dev_ready_i        (dev_ready),
      .dev_rsp_valid_i    (dev_rsp_valid),
      .dev_rsp_i          (dev_rsp),
      .axidev_valid_i     (axidev_valid),
      .axidev_req_i       (axidev_req),
      .axidev_ready_o     (axidev_ready),
      .axidev_rsp_valid_o (axidev_rsp_valid),
      .axidev_rsp_o       (axidev_rsp),
      .irq_i              (core_irq),
      .mtime_i            (mtime),
      .retire_o           (retire),
      .fp_done_o          (fp_done),
      .irq_ack_o          (irq_ack),
      .irq_ack_id_o       (irq_ack_id),
      .irq_ack_cause_o    (irq_ack_cause),
      .nmi_ack_o          (nmi_ack),
      .exc_ack_o          (exc_ack),
      .mret_o             (core_mret),
      .wfi_o              (core_wfi),
      .dbg_ctrl_i         (core_dbg_ctrl),
      .dbg_sts_o          (dbg_sts),
      .dbg_abs_cmd_i      (dbg_abs_cmd),
      .dbg_abs_rsp_o      (dbg_abs_rsp),
      .dbg_trig_cfg_i     (dbg_trig_cfg),
      .dbg_trig_fire_o    (dbg_trig_fire),
      .pma_i              (pma),
      .excl_retry_i       (excl_retry),
      .excl_fail_o        (excl_fail),
      .tcm_page_valid_i   (lpage_valid[LPAGE_TCM]),
      .tcm_page_req_i     (lpage_req),
      .tcm_page_rsp_o     (tcm_page_rsp),
      .itcm_err_valid_o   (itcm_err_valid),
      .itcm_err_o         (itcm_err),
      .dtcm_err_valid_o   (dtcm_err_valid),
      .dtcm_err_o         (dtcm_err),
      .ic_err_valid_o     (ic_err_valid),
      .ic_err_o           (ic_err),
      .axi_i_err_valid_o  (axi_i_err_valid),
      .axi_i_err_o        (axi_i_err),
      .dc_err_valid_o     (dc_err_valid),
      .dc_err_o           (dc_err),
      .axi_d_err_valid_o  (axi_d_err_valid),
      .axi_d_err_o        (axi_d_err),
      .axi_timeout_limit_i(axi_timeout_limit),
      .inject_i           (inject),
      .inject_ack_o       (inject_ack)
  );

  // ---------------------------------------------------------------------------------------------
  // Core-local subsystem: device bridge, core-local block, interrupt controller, timer, memory
  // attributes, fault collector
  // ---------------------------------------------------------------------------------------------
  ib_local_sub #(
      .Cfg     (Cfg),
      .ExtTimer(InCluster)
  ) u_local_sub (
      .clk_i              (clk_i),
      .rst_ni             (rst_core_n),
      .dev_valid_i        (dev_valid),
      .dev_req_i          (dev_req),
      .dev_ready_o        (dev_ready),
      .dev_rsp_valid_o    (dev_rsp_valid),
      .dev_rsp_o          (dev_rsp),
      .periph_req_o       (periph_req_o),
      .periph_we_o        (periph_we_o),
      .periph_addr_o      (periph_addr_o),
      .periph_be_o        (periph_be_o),
      .periph_wdata_o     (periph_wdata_o),
      .periph_rvalid_i    (periph_rvalid_i),
      .periph_rdata_i     (periph_rdata_i),
      .periph_err_i       (periph_err_i),
      .axidev_valid_o     (axidev_valid),
      .axidev_req_o       (axidev_req),
      .axidev_ready_i     (axidev_ready),
      .axidev_rsp_valid_i (axidev_rsp_valid),
      .axidev_rsp_i       (axidev_rsp),
      .page_valid_o       (lpage_valid),
      .page_req_o         (lpage_req),
      .tcm_page_rsp_i     (tcm_page_rsp),
      .trace_page_rsp_i   (trace_page_rsp),
      .ls_page_present_i  (ls_page_present_i),
      .ls_page_rsp_i      (ls_page_rsp_i),
      .irq_i              (irq_sync_i),
      .nmi_i              (nmi_sync_i),
      .core_irq_o         (core_irq),
      .mtime_o            (mtime),
      .ext_mtime_i        (cl_mtime_i),
      .ext_mtip_i         (cl_mtip_i),
      .ext_msip_i         (cl_msip_i),
      .irq_ack_i          (irq_ack),
      .irq_ack_id_i       (irq_ack_id),
      .irq_ack_cause_i    (irq_ack_cause),
      .exc_ack_i          (exc_ack),
      .mret_i             (core_mret),
      .pma_o              (pma),
      .excl_retry_o       (excl_retry),
      .excl_fail_i        (excl_fail),
      .itcm_err_valid_i   (itcm_err_valid),
      .itcm_err_i         (itcm_err),
      .dtcm_err_valid_i   (dtcm_err_valid),
      .dtcm_err_i         (dtcm_err),
      .ic_err_valid_i     (ic_err_valid),
      .ic_err_i           (ic_err),
      .axi_i_err_valid_i  (axi_i_err_valid),
      .axi_i_err_i        (axi_i_err),
      .dc_err_valid_i     (dc_err_valid),
      .dc_err_i           (dc_err),
      .axi_d_err_valid_i  (axi_d_err_valid),
      .axi_d_err_i        (axi_d_err),
      .ls_err_valid_i     (ls_err_valid_i),
      .ls_err_i           (ls_err_i),
      .retire_i           (retire),
      .fetch_enable_i     (fetch_enable_sync),
      .halted_i           (core_halted),
      .wfi_i              (core_wfi),
      .nmi_ack_i          (nmi_ack),
      .wdt_cfg_o          (wdt_cfg_o),
      .wdt_cfg_write_o    (wdt_cfg_write_o),
      .wdt_kick_o         (wdt_kick_o),
      .wdt_cfg_busy_i     (wdt_cfg_busy_i),
      .wdt_kick_busy_i    (wdt_kick_busy_i),
      .wdt_err_valid_i    (wdt_err_valid_i),
      .wdt_err_i          (wdt_err_i),
      .wdt_exp_i          (wdt_exp_i),
      .axi_timeout_limit_o(axi_timeout_limit),
      .inject_o           (inject),
      .inject_ack_i       (inject_ack),
      .fault_o            (fault_o),
      .safe_state_o       (safe_state_o),
      .reset_req_o        (reset_req_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Debug subsystem: debug registers and instruction trace (free-running core clock, debug
  // reset), reached from the shell's APB crossing
  // ---------------------------------------------------------------------------------------------
  ib_dbg_sub #(
      .Cfg(Cfg)
  ) u_dbg_sub (
      .clk_i             (clk_i),
      .rst_ni            (rst_dbg_core_n),
      .core_rst_ni       (rst_core_n),
      .req_valid_i       (dbg_req_valid_i),
      .req_i             (dbg_req_i),
      .req_ready_o       (dbg_req_ready_o),
      .rsp_valid_o       (dbg_rsp_valid_o),
      .rsp_o             (dbg_rsp_o),
      .rsp_ready_i       (dbg_rsp_ready_i),
      .core_up_o         (dbg_core_up_o),
      .ctrl_o            (dbg_ctrl),
      .sts_i             (dbg_sts),
      .abs_cmd_o         (dbg_abs_cmd),
      .abs_rsp_i         (dbg_abs_rsp),
      .trig_cfg_o        (dbg_trig_cfg),
      .trig_fire_i       (dbg_trig_fire),
      .retire_i          (retire),
      .trace_page_valid_i(lpage_valid[LPAGE_TRACE]),
      .trace_page_req_i  (lpage_req),
      .trace_page_rsp_o  (trace_page_rsp)
  );

  // ---------------------------------------------------------------------------------------------
  // Lockstep page and compare taps
  // ---------------------------------------------------------------------------------------------
  assign ls_page_valid_o = lpage_valid[LPAGE_LS];
  assign ls_page_req_o   = lpage_req;
  assign retire_o        = retire;
  assign fp_done_o       = fp_done;
  assign irq_ack_o       = irq_ack;
  assign irq_ack_id_o    = irq_ack_id;
  assign irq_ack_cause_o = irq_ack_cause;
  assign nmi_ack_o       = nmi_ack;
  assign exc_ack_o       = exc_ack;
  assign mret_o          = core_mret;

  // Inputs not used: the selects of pages without a unit.
  logic unused_inputs;
  assign unused_inputs = ^lpage_valid;

endmodule : ib_complex
