// ib_complex: the core complex of ib_top, all on the core clock.
// Function: core, TCM subsystem (ib_tcm_sub: ITCM and DTCM with their RAMs, AXI4 slave into the
//   TCMs, scrubbers, TCM page), I-cache and AXI4 instruction master, D-cache and AXI4 data
//   master, device bridge (peripheral port, core-local
//   register block), interrupt controller and machine timer, fault collector, debug registers.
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
// Combinational paths from inputs to outputs: those of the units (their chapters give them);
//   the glue logic here adds none.
`include "ib_axi_typedef.svh"

module ib_complex
  import ib_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_abs_pkg::*;
  import ib_dbg_trig_pkg::*;
  import ib_fault_pkg::ib_wdt_cfg_t;
  import ib_fault_pkg::ib_wdt_exp_t;
#(
    parameter  ib_cfg_t     Cfg   = IbCfgDefault,
    localparam int unsigned AxiDw = Cfg.AxiDataWidth,
    localparam int unsigned AxiIw = Cfg.AxiIdWidth,
    localparam int unsigned AxiSw = AxiDw / 8,
    localparam int unsigned IrqN  = Cfg.IrqSources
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
  typedef ib_dcache_pkg::dcs_req_t dcs_req_t;
  typedef ib_dcache_pkg::dcs_rsp_t dcs_rsp_t;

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
  // Fetch enable: synchronized in the shell, so the first fetch starts from a register. The boot
  // address is static from reset on; it is registered so that the first fetch address comes from
  // a register too.
  // ---------------------------------------------------------------------------------------------
  logic [31:0] boot_addr_q;

  // Datapath: loaded until fetch is enabled, then held.
  always_ff @(posedge clk_i) begin
    if (!fetch_enable_sync) begin
      boot_addr_q <= boot_addr_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Core
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PmpW = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1;
  typedef ib_pmp_pkg::ib_pmp_entry_t [PmpW-1:0] pmp_entries_t;

  logic                 imem_valid;
  ib_imem_req_t         imem_req;
  logic                 imem_gnt;
  logic                 imem_rsp_valid;
  ib_mem_rsp_t          imem_rsp;
  logic                 itcm_d_valid;
  ib_tcm_req_t          itcm_d_req;
  logic                 itcm_d_gnt;
  logic                 itcm_d_rsp_valid;
  ib_mem_rsp_t          itcm_d_rsp;
  logic                 dtcm_d_valid;
  ib_tcm_req_t          dtcm_d_req;
  logic                 dtcm_d_gnt;
  logic                 dtcm_d_rsp_valid;
  ib_mem_rsp_t          dtcm_d_rsp;
  logic                 dc_valid;
  ib_tcm_req_t          dc_req;
  logic                 dc_rsp_valid;
  ib_mem_rsp_t          dc_rsp;
  logic                 drain_valid;
  ib_tcm_req_t          drain_req;
  logic                 drain_gnt;
  logic                 dev_valid;
  ib_dev_req_t          dev_req;
  logic                 dev_ready;
  logic                 dev_rsp_valid;
  ib_dev_rsp_t          dev_rsp;
  logic                 dma_wr_valid;
  ib_dma_wr_t           dma_wr;
  ib_irq_t              core_irq;
  logic          [63:0] mtime;
  ib_retire_t    [ 1:0] retire;
  ib_fp_done_t          fp_done;
  // Trap entries and MRET, for the interrupt controller's running-level stack
  logic                 irq_ack;
  logic          [ 6:0] irq_ack_id;
  logic          [ 4:0] irq_ack_cause;
  logic                 nmi_ack;
  logic                 core_mret;
  logic                 exc_ack;
  // WFI: core clock gating; debug halt request (a level of the debug registers)
  logic                 clk_core;
  logic                 core_sleep;
  logic                 core_wfi;  // the core waits in WFI (retire watchdog paused)
  logic                 core_req_active;
  logic                 dbg_halt_req;
  // Run-control debug (rtl/debug): control levels and the core's debug-mode state
  ib_dbg_ctrl_t         dbg_ctrl;
  ib_dbg_sts_t          dbg_sts;

  // Abstract command from the debug registers to the core's engine, and its answer
  ib_abs_cmd_t          dbg_abs_cmd;
  ib_abs_rsp_t          dbg_abs_rsp;
  ib_trig_cfg_t         dbg_trig_cfg;  // trigger registers -> core
  ib_trig_hit_t         dbg_trig_fire;  // fired triggers, core -> HIT bits
  logic                 core_halted;
  // Cache control from the CSRs and status of the caches
  ib_cache_ctl_t        cache_ctl;
  ib_cache_sts_t        cache_sts;
  // Fetch port flush and I-cache performance events
  logic                 imem_flush;
  logic                 imem_flush_itcm;  // the ITCM arbitration's copy of imem_flush
  logic                 imem_itcm;  // the fetch request's block is in the ITCM
  logic                 imem_dbl;  // the fetch request asks for the following block too
  logic                 imem_dbl_use;  // and uses it
  logic                 imem_dbl_gnt;
  ib_mem_rsp_t          imem_rsp_hi;  // the following block of a double grant
  logic                 imem_hi_valid;  // imem_rsp_hi carries it
  // I-cache speculation control: PMP result of the fetch request, no older instruction in
  // flight, PMP entries (for the I-cache's own reads: next-line prefetch, upper block)
  logic                 imem_deny;
  logic                 fetch_nonspec;
  pmp_entries_t         core_pmp_entry;
  logic                 ic_busy;
  logic                 ic_perf_miss;
  logic                 ic_perf_fill_wait;
  logic                 ic_idle;  // no I-cache request outstanding

  // D-cache: read grant, busy flag, sequenced port, line evictions, miss event, PMP denial of
  // the read in its lookup, no core request outstanding
  logic                 dc_gnt;
  logic                 dc_busy;
  logic                 dc_core_idle;
  logic                 dcs_valid;
  dcs_req_t             dcs_req;
  logic                 dcs_gnt;
  logic                 dcs_done;
  dcs_rsp_t             dcs_rsp;
  logic                 dc_evict_valid;
  logic          [31:0] dc_evict_addr;
  logic                 dc_evict_set;  // only the set of dc_evict_addr is known
  logic                 dc_wr_idle;  // no posted store awaits its B (FENCE)
  logic                 dc_miss;
  logic                 dc_deny;
  logic                 dc_live;
  logic                 dc_oldest;
  logic                 itcm_d_rd_drop;  // the LSU dropped its ITCM read of the last cycle
  logic                 dtcm_d_rd_drop;  // ... its DTCM read
  logic                 itcm_d_stale;  // the word of the LSU's last ITCM read was written since
  logic                 dtcm_d_stale;  // ... of its last DTCM read

  always_comb begin
    cache_sts         = '0;
    cache_sts.ic_busy = ic_busy;
    cache_sts.dc_busy = dc_busy;
  end

  ib_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk_i           (clk_core),
      .rst_ni          (rst_core_n),
      .hart_id_i       (hart_id_i),
      .boot_addr_i     (boot_addr_q),
      .fetch_enable_i  (fetch_enable_sync),
      .imem_valid_o    (imem_valid),
      .imem_req_o      (imem_req),
      .imem_gnt_i      (imem_gnt),
      .imem_rsp_valid_i(imem_rsp_valid),
      .imem_rsp_i      (imem_rsp),
      .itcm_valid_o    (itcm_d_valid),
      .itcm_req_o      (itcm_d_req),
      .itcm_gnt_i      (itcm_d_gnt),
      .itcm_rsp_valid_i(itcm_d_rsp_valid),
      .itcm_rsp_i      (itcm_d_rsp),
      .dtcm_valid_o    (dtcm_d_valid),
      .dtcm_req_o      (dtcm_d_req),
      .dtcm_gnt_i      (dtcm_d_gnt),
      .dtcm_rsp_valid_i(dtcm_d_rsp_valid),
      .dtcm_rsp_i      (dtcm_d_rsp),
      .dc_valid_o      (dc_valid),
      .dc_req_o        (dc_req),
      .dc_gnt_i        (dc_gnt),
      .dc_rsp_valid_i  (dc_rsp_valid),
      .dc_rsp_i        (dc_rsp),
      .drain_valid_o   (drain_valid),
      .drain_req_o     (drain_req),
      .drain_gnt_i     (drain_gnt),
      .dev_valid_o     (dev_valid),
      .dev_req_o       (dev_req),
      .dev_ready_i     (dev_ready),
      .dev_rsp_valid_i (dev_rsp_valid),
      .dev_rsp_i       (dev_rsp),
      .dma_wr_valid_i  (dma_wr_valid),
      .dma_wr_i        (dma_wr),
      .irq_i           (core_irq),
      .mtime_i         (mtime),
      .retire_o        (retire),
      .fp_done_o       (fp_done),
      .irq_ack_o       (irq_ack),
      .irq_ack_id_o    (irq_ack_id),
      .irq_ack_cause_o (irq_ack_cause),
      .nmi_ack_o       (nmi_ack),
      .mret_o          (core_mret),
      .cache_ctl_o     (cache_ctl),
      .cache_sts_i     (cache_sts),
      .exc_ack_o       (exc_ack),
      .dbg_halt_req_i  (dbg_halt_req),
      .sleep_o         (core_sleep),
      .wfi_o           (core_wfi),
      .imem_flush_o    (imem_flush),
      .imem_flush_tcm_o(imem_flush_itcm),
      .imem_itcm_o     (imem_itcm),
      .ic_miss_i       (ic_perf_miss),
      .ic_fill_wait_i  (ic_perf_fill_wait),
      .dcs_valid_o     (dcs_valid),
      .dcs_req_o       (dcs_req),
      .dcs_gnt_i       (dcs_gnt),
      .dcs_done_i      (dcs_done),
      .dcs_rsp_i       (dcs_rsp),
      .dc_evict_valid_i(dc_evict_valid),
      .dc_evict_addr_i (dc_evict_addr),
      .dc_evict_set_i  (dc_evict_set),
      .dc_wr_idle_i    (dc_wr_idle),
      .dc_miss_i       (dc_miss),
      .dc_deny_o       (dc_deny),
      .dbg_ctrl_i      (dbg_ctrl),
      .dbg_sts_o       (dbg_sts),
      .dc_live_o       (dc_live),
      .dc_oldest_o     (dc_oldest),
      .dbg_abs_cmd_i   (dbg_abs_cmd),
      .dbg_abs_rsp_o   (dbg_abs_rsp),
      .imem_dbl_o      (imem_dbl),
      .imem_dbl_use_o  (imem_dbl_use),
      .imem_dbl_gnt_i  (imem_dbl_gnt),
      .imem_rsp_hi_i   (imem_rsp_hi),
      .imem_hi_valid_i (imem_hi_valid),
      .dbg_trig_cfg_i  (dbg_trig_cfg),
      .dbg_trig_fire_o (dbg_trig_fire),
      .itcm_rd_drop_o  (itcm_d_rd_drop),
      .dtcm_rd_drop_o  (dtcm_d_rd_drop),
      .itcm_stale_i    (itcm_d_stale),
      .dtcm_stale_i    (dtcm_d_stale),
      .imem_deny_o     (imem_deny),
      .fetch_nonspec_o (fetch_nonspec),
      .pmp_entry_o     (core_pmp_entry)
  );

  assign dbg_halt_req = dbg_ctrl.halt_req;
  // The core is in debug mode (pauses the retire watchdog of the fault collector).
  assign core_halted = dbg_sts.halted;

  // Core clock: stopped in the WFI wait state once the core is idle. The interrupt controller,
  // timer, synchronizers, TCMs, AXI slave, device bridge and core-local block stay on clk_i.
  // An I-cache request still to be answered keeps the clock too: the response must reach fetch.
  // So does the D-cache while it holds a read, a sequenced operation or a drained store of the
  // core (its answers and its eviction pulses must reach the LSU).
  assign core_req_active = imem_valid || itcm_d_valid || dtcm_d_valid || dc_valid
                        || drain_valid || dev_valid || !ic_idle || dcs_valid || !dc_core_idle;

  /* verilator lint_off PINCONNECTEMPTY */
  ib_core_clk_ctl #(
      .Cfg(Cfg)
  ) u_core_clk_ctl (
      .clk_i         (clk_i),
      .rst_ni        (rst_core_n),
      .test_en_i     (1'b0),
      .sleep_i       (core_sleep),
      .req_active_i  (core_req_active),
      .irq_i         (core_irq),
      .dbg_halt_req_i(dbg_halt_req),
      .dma_wr_valid_i(dma_wr_valid),
      .clk_core_o    (clk_core),
      .gated_o       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The NMI input is synchronized by the shell (level, held by its source until the handler
  // clears the cause). The fault collector's request is a level held until the handler clears
  // its cause in the collector.
  logic nmi_sync;
  logic fault_nmi;

  assign nmi_sync = nmi_sync_i;
  // ---------------------------------------------------------------------------------------------
  // Routing of the fetch port and the store-buffer drain by region
  // ---------------------------------------------------------------------------------------------
  // ITCM addresses go to the ITCM, every other fetch to the I-cache (which answers an access
  // error, without a bus cycle, outside AXI memory and the AXI device region). Responses stay in
  // order: an ITCM request (answered exactly one cycle after its grant) is granted only while
  // the I-cache holds no request, or in a flush cycle, in which the I-cache drops what it holds;
  // an I-cache request answers at least one cycle after its grant.
  logic        fetch_itcm;
  logic        itcm_f_ok;
  logic        itcm_f_gnt;
  logic        itcm_f_rsp_valid;
  ib_mem_rsp_t itcm_f_rsp;
  logic        ic_gnt;
  logic        ic_rsp_valid;
  ib_mem_rsp_t ic_rsp;
  logic        itcm_f_dbl_gnt;
  ib_mem_rsp_t itcm_f_rsp_hi;

  // Both from fetch's short next-pc selection: the region decoded per candidate pc, and the
  // ITCM arbitration's own copy of the flush.
  assign fetch_itcm = imem_itcm;
  assign itcm_f_ok  = ic_idle || imem_flush_itcm;
  assign imem_gnt   = fetch_itcm ? (itcm_f_gnt && itcm_f_ok) : ic_gnt;

  always_comb begin
    imem_rsp_valid = itcm_f_rsp_valid || ic_rsp_valid;
    imem_rsp       = ic_rsp_valid ? ic_rsp : itcm_f_rsp;
  end

  // Double-width fetch: the ITCM reads the following block from its other bank when that bank
  // is free and answers both at once; the I-cache reads the next line's set with the line's
  // (double grant of a cacheable request) and answers the following block with the response
  // when it hits in that read, else as the next response.
  logic        ic_dbl_gnt;
  ib_mem_rsp_t ic_rsp_hi;
  logic        ic_hi_valid;

  assign imem_dbl_gnt  = fetch_itcm ? itcm_f_dbl_gnt : ic_dbl_gnt;
  assign imem_rsp_hi   = ic_rsp_valid ? ic_rsp_hi : itcm_f_rsp_hi;
  assign imem_hi_valid = ic_rsp_valid ? ic_hi_valid : 1'b1;

  // The drain goes to the ITCM, the DTCM or the D-cache (AXI memory): the LSU enters stores to
  // no other region into the store buffer (asserted below).
  logic drain_itcm;
  logic drain_dtcm;
  logic drain_dc;
  logic itcm_drain_gnt;
  logic dtcm_drain_gnt;
  logic dc_drain_gnt;

  assign drain_itcm = ib_in_tcm(drain_req.addr, Cfg.ItcmBase, Cfg.ItcmBytes);
  assign drain_dtcm = ib_in_tcm(drain_req.addr, Cfg.DtcmBase, Cfg.DtcmBytes);
  assign drain_dc   = ib_in_pow2(drain_req.addr, Cfg.AxiMemBase, IbAxiMemSizeLog2);

  always_comb begin
    if (drain_itcm) begin
      drain_gnt = itcm_drain_gnt;
    end else if (drain_dtcm) begin
      drain_gnt = dtcm_drain_gnt;
    end else begin
      drain_gnt = dc_drain_gnt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AXI4 slave port into the TCMs
  // ---------------------------------------------------------------------------------------------
  // Channel structs of the slave port (ib_tcm_sub).
  axi_ax_t s_aw;
  axi_w_t  s_w;
  axi_b_t  s_b;
  axi_ax_t s_ar;
  axi_r_t  s_r;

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

  // ---------------------------------------------------------------------------------------------
  // ITCM and DTCM: error events and injection of the TCM subsystem (ib_tcm_sub, instanced with
  // the core-local register pages below)
  // ---------------------------------------------------------------------------------------------
  logic           [IbErrTcmDets-1:0] itcm_err_valid;
  ib_err_event_t  [IbErrTcmDets-1:0] itcm_err;
  logic           [IbErrTcmDets-1:0] dtcm_err_valid;
  ib_err_event_t  [IbErrTcmDets-1:0] dtcm_err;

  // Error injection: the injection inputs are idle until the fault collector drives them.
  ib_inject_t                        inject;
  ib_inject_ack_t                    inject_ack;
  ib_reg_rsp_t                       tcm_page_rsp;
  logic                              itcm_inject_done;
  logic                              dtcm_inject_done;
  logic                              ic_inject_done;
  logic                              dc_inject_done;
  logic                              dc_tag_inject_done;

  always_comb begin
    inject_ack             = '0;
    inject_ack.itcm_done   = itcm_inject_done;
    inject_ack.dtcm_done   = dtcm_inject_done;
    inject_ack.ic_tag_done = ic_inject_done;
    inject_ack.dc_done     = dc_inject_done;
    inject_ack.dc_tag_done = dc_tag_inject_done;
  end

  // ---------------------------------------------------------------------------------------------
  // Device accesses: peripheral port, core-local register block, AXI device path
  // ---------------------------------------------------------------------------------------------
  logic               periph_timeout;
  logic        [31:0] periph_timeout_limit;
  logic               local_valid;
  ib_dev_req_t        local_req;
  ib_dev_rsp_t        local_rsp;
  logic               axidev_valid;
  ib_dev_req_t        axidev_req;
  logic               axidev_ready;
  logic               axidev_rsp_valid;
  ib_dev_rsp_t        axidev_rsp;

  ib_dev_bridge #(
      .Cfg(Cfg)
  ) u_dev_bridge (
      .clk_i             (clk_i),
      .rst_ni            (rst_core_n),
      .dev_valid_i       (dev_valid),
      .dev_req_i         (dev_req),
      .dev_ready_o       (dev_ready),
      .dev_rsp_valid_o   (dev_rsp_valid),
      .dev_rsp_o         (dev_rsp),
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
      .axidev_valid_o    (axidev_valid),
      .axidev_req_o      (axidev_req),
      .axidev_ready_i    (axidev_ready),
      .axidev_rsp_valid_i(axidev_rsp_valid),
      .axidev_rsp_i      (axidev_rsp)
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
  ib_reg_rsp_t                    trace_page_rsp;  // instruction trace page
  ib_reg_rsp_t                    mem_page_rsp;  // memory attributes, exclusive retry limit

  ib_local_regs #(
      .Cfg(Cfg)
  ) u_local_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_core_n),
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
    lpage_present[LPAGE_TIMER] = 1'b1;
    lpage_rsp[LPAGE_TIMER]     = tmr_page_rsp;
    lpage_present[LPAGE_TCM]   = 1'b1;
    lpage_rsp[LPAGE_TCM]       = tcm_page_rsp;
    lpage_present[LPAGE_FAULT] = 1'b1;
    lpage_rsp[LPAGE_FAULT]     = fault_page_rsp;
    lpage_present[LPAGE_TRACE] = 1'b1;
    lpage_rsp[LPAGE_TRACE]     = trace_page_rsp;
    lpage_present[LPAGE_MEM]   = 1'b1;
    lpage_rsp[LPAGE_MEM]       = mem_page_rsp;
    lpage_present[LPAGE_LS]    = ls_page_present_i;
    lpage_rsp[LPAGE_LS]        = ls_page_rsp_i;
  end

  // Memory attribute regions and the exclusive retry limit (page LPAGE_MEM).
  ib_pma_t       pma;
  logic    [7:0] excl_retry;
  logic          excl_fail;

  ib_mem_attr #(
      .Cfg(Cfg)
  ) u_mem_attr (
      .clk_i       (clk_i),
      .rst_ni      (rst_core_n),
      .reg_valid_i (lpage_valid[LPAGE_MEM]),
      .reg_req_i   (lpage_req),
      .reg_rsp_o   (mem_page_rsp),
      .pma_o       (pma),
      .excl_retry_o(excl_retry),
      .excl_fail_i (excl_fail)
  );

  // ---------------------------------------------------------------------------------------------
  // D-cache, uncached and AXI device paths, AXI4 data master
  // ---------------------------------------------------------------------------------------------
  axi_ax_t       d_aw;
  axi_w_t        d_w;
  axi_b_t        d_b;
  axi_ax_t       d_ar;
  axi_r_t        d_r;

  // Interrupt controller (page LPAGE_IRQ) and machine timer (page LPAGE_TIMER).
  logic          irq_meip;
  logic    [6:0] irq_ext_id;
  logic          tmr_mtip;
  logic          tmr_msip;

  ib_irq_ctrl #(
      .Cfg(Cfg)
  ) u_irq_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .irq_i          (irq_sync_i),
      .reg_valid_i    (lpage_valid[LPAGE_IRQ]),
      .reg_req_i      (lpage_req),
      .reg_rsp_o      (irq_page_rsp),
      .irq_ack_i      (irq_ack),
      .irq_ack_id_i   (irq_ack_id),
      .irq_ack_cause_i(irq_ack_cause),
      .exc_ack_i      (exc_ack),
      .mret_i         (core_mret),
      .meip_o         (irq_meip),
      .ext_id_o       (irq_ext_id)
  );

  ib_mtimer #(
      .Cfg(Cfg)
  ) u_mtimer (
      .clk_i      (clk_i),
      .rst_ni     (rst_core_n),
      .reg_valid_i(lpage_valid[LPAGE_TIMER]),
      .reg_req_i  (lpage_req),
      .reg_rsp_o  (tmr_page_rsp),
      .mtime_o    (mtime),
      .mtip_o     (tmr_mtip),
      .msip_o     (tmr_msip)
  );

  always_comb begin
    core_irq        = '0;
    core_irq.meip   = irq_meip;
    core_irq.ext_id = irq_ext_id;
    core_irq.mtip   = tmr_mtip;
    core_irq.msip   = tmr_msip;
    core_irq.nmi    = nmi_sync || fault_nmi;
  end

  // TCM subsystem: ITCM and DTCM with their RAMs, AXI4 slave port, scrubbers, TCM
  // configuration page (starvation limits, scrubbers).
  ib_tcm_sub #(
      .Cfg      (Cfg),
      .ax_chan_t(axi_ax_t),
      .w_chan_t (axi_w_t),
      .b_chan_t (axi_b_t),
      .r_chan_t (axi_r_t)
  ) u_tcm_sub (
      .clk_i             (clk_i),
      .rst_ni            (rst_core_n),
      .fetch_valid_i     (imem_valid && fetch_itcm && itcm_f_ok),
      .fetch_req_i       (fetch_req(imem_req)),
      .fetch_dbl_i       (imem_dbl),
      .fetch_gnt_o       (itcm_f_gnt),
      .fetch_dbl_gnt_o   (itcm_f_dbl_gnt),
      .fetch_rsp_valid_o (itcm_f_rsp_valid),
      .fetch_rsp_o       (itcm_f_rsp),
      .fetch_rsp_hi_o    (itcm_f_rsp_hi),
      .itcm_d_valid_i    (itcm_d_valid),
      .itcm_d_req_i      (itcm_d_req),
      .itcm_d_gnt_o      (itcm_d_gnt),
      .itcm_d_rsp_valid_o(itcm_d_rsp_valid),
      .itcm_d_rsp_o      (itcm_d_rsp),
      .itcm_d_drop_i     (itcm_d_rd_drop),
      .itcm_d_stale_o    (itcm_d_stale),
      .dtcm_d_valid_i    (dtcm_d_valid),
      .dtcm_d_req_i      (dtcm_d_req),
      .dtcm_d_gnt_o      (dtcm_d_gnt),
      .dtcm_d_rsp_valid_o(dtcm_d_rsp_valid),
      .dtcm_d_rsp_o      (dtcm_d_rsp),
      .dtcm_d_drop_i     (dtcm_d_rd_drop),
      .dtcm_d_stale_o    (dtcm_d_stale),
      .itcm_drain_valid_i(drain_valid && drain_itcm),
      .dtcm_drain_valid_i(drain_valid && drain_dtcm),
      .drain_req_i       (drain_req),
      .itcm_drain_gnt_o  (itcm_drain_gnt),
      .dtcm_drain_gnt_o  (dtcm_drain_gnt),
      .aw_valid_i        (s_axi_awvalid_i),
      .aw_i              (s_aw),
      .aw_ready_o        (s_axi_awready_o),
      .w_valid_i         (s_axi_wvalid_i),
      .w_i               (s_w),
      .w_ready_o         (s_axi_wready_o),
      .b_valid_o         (s_axi_bvalid_o),
      .b_o               (s_b),
      .b_ready_i         (s_axi_bready_i),
      .ar_valid_i        (s_axi_arvalid_i),
      .ar_i              (s_ar),
      .ar_ready_o        (s_axi_arready_o),
      .r_valid_o         (s_axi_rvalid_o),
      .r_o               (s_r),
      .r_ready_i         (s_axi_rready_i),
      .dma_wr_valid_o    (dma_wr_valid),
      .dma_wr_o          (dma_wr),
      .reg_valid_i       (lpage_valid[LPAGE_TCM]),
      .reg_req_i         (lpage_req),
      .reg_rsp_o         (tcm_page_rsp),
      .itcm_err_valid_o  (itcm_err_valid),
      .itcm_err_o        (itcm_err),
      .dtcm_err_valid_o  (dtcm_err_valid),
      .dtcm_err_o        (dtcm_err),
      .itcm_inject_arm_i (inject.itcm_arm),
      .dtcm_inject_arm_i (inject.dtcm_arm),
      .inject_mask_i     (inject.flip_mask),
      .itcm_inject_done_o(itcm_inject_done),
      .dtcm_inject_done_o(dtcm_inject_done)
  );

  // ---------------------------------------------------------------------------------------------
  // Fault collector: error logs, bus timeout limits, retire watchdog, windowed watchdog
  // registers (its crossing and counter are in the shell), injection
  // ---------------------------------------------------------------------------------------------
  // Error events of the D-cache and the data master, of the I-cache and the AXI instruction
  // master, for the fault collector
  logic           [           IbErrDcDets-1:0] dc_err_valid;
  ib_err_event_t  [           IbErrDcDets-1:0] dc_err;
  logic           [         IbErrAxiDDets-1:0] axi_d_err_valid;
  ib_err_event_t  [         IbErrAxiDDets-1:0] axi_d_err;
  logic           [           IbErrIcDets-1:0] ic_err_valid;
  ib_err_event_t  [           IbErrIcDets-1:0] ic_err;
  logic           [         IbErrAxiIDets-1:0] axi_i_err_valid;
  ib_err_event_t  [         IbErrAxiIDets-1:0] axi_i_err;

  logic           [ib_fault_pkg::FltPorts-1:0] fault_err_valid;
  ib_err_event_t  [ib_fault_pkg::FltPorts-1:0] fault_err;
  logic           [                       1:0] retire_insn;
  logic           [                      31:0] retire_pc;
  logic           [                      31:0] axi_timeout_limit;
  ib_inject_t                                  fault_inject;
  ib_inject_ack_t                              fault_inject_ack;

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
    fault_err_valid[FpItcm+:IbErrTcmDets]    = itcm_err_valid;
    fault_err[FpItcm+:IbErrTcmDets]          = itcm_err;
    fault_err_valid[FpDtcm+:IbErrTcmDets]    = dtcm_err_valid;
    fault_err[FpDtcm+:IbErrTcmDets]          = dtcm_err;
    fault_err_valid[FpIc+:IbErrIcDets]       = ic_err_valid;
    fault_err[FpIc+:IbErrIcDets]             = ic_err;
    fault_err_valid[FpAxiI+:IbErrAxiIDets]   = axi_i_err_valid;
    fault_err[FpAxiI+:IbErrAxiIDets]         = axi_i_err;
    fault_err_valid[FpDc+:IbErrDcDets]       = dc_err_valid;
    fault_err[FpDc+:IbErrDcDets]             = dc_err;
    fault_err_valid[FpAxiD+:IbErrAxiDDets]   = axi_d_err_valid;
    fault_err[FpAxiD+:IbErrAxiDDets]         = axi_d_err;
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
  assign retire_insn[0]   = (retire[0].kind == RET_INSN);
  assign retire_insn[1]   = (retire[1].kind == RET_INSN);
  assign retire_pc        = retire_insn[1] ? retire[1].pc : retire[0].pc;

  // Injection: every target (TCMs, I-cache tags, D-cache data and tags) answers its arm.
  assign inject           = fault_inject;
  assign fault_inject_ack = inject_ack;

  ib_fault #(
      .Cfg(Cfg)
  ) u_fault (
      .clk_i                 (clk_i),
      .rst_ni                (rst_core_n),
      .err_valid_i           (fault_err_valid),
      .err_i                 (fault_err),
      .retire_valid_i        (retire_insn),
      .retire_pc_i           (retire_pc),
      .fetch_enable_i        (fetch_enable_sync),
      .halted_i              (core_halted),
      .wfi_i                 (core_wfi),
      .nmi_ack_i             (nmi_ack),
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
      .axi_timeout_limit_o   (axi_timeout_limit),
      .periph_timeout_limit_o(periph_timeout_limit),
      .inject_o              (fault_inject),
      .inject_ack_i          (fault_inject_ack),
      .nmi_o                 (fault_nmi),
      .fault_o               (fault_o),
      .safe_state_o          (safe_state_o),
      .reset_req_o           (reset_req_o)
  );

  always_comb begin
    d_b.id   = m_axi_d_bid_i;
    d_b.resp = m_axi_d_bresp_i;
    d_r.id   = m_axi_d_rid_i;
    d_r.data = m_axi_d_rdata_i;
    d_r.resp = m_axi_d_rresp_i;
    d_r.last = m_axi_d_rlast_i;
  end

  ib_dside #(
      .Cfg      (Cfg),
      .aw_chan_t(axi_ax_t),
      .w_chan_t (axi_w_t),
      .b_chan_t (axi_b_t),
      .ar_chan_t(axi_ax_t),
      .r_chan_t (axi_r_t)
  ) u_dside (
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .cache_ctl_i    (cache_ctl),
      .pma_i          (pma),
      .excl_retry_i   (excl_retry),
      .excl_fail_o    (excl_fail),
      .dc_busy_o      (dc_busy),
      .core_idle_o    (dc_core_idle),
      .wr_idle_o      (dc_wr_idle),
      .rd_valid_i     (dc_valid),
      .rd_req_i       (dc_req),
      .rd_gnt_o       (dc_gnt),
      .rd_rsp_valid_o (dc_rsp_valid),
      .rd_rsp_o       (dc_rsp),
      .rd_deny_i      (dc_deny),
      .rd_live_i      (dc_live),
      .rd_oldest_i    (dc_oldest),
      .st_valid_i     (drain_valid && drain_dc),
      .st_req_i       (drain_req),
      .st_gnt_o       (dc_drain_gnt),
      .dcs_valid_i    (dcs_valid),
      .dcs_req_i      (dcs_req),
      .dcs_gnt_o      (dcs_gnt),
      .dcs_done_o     (dcs_done),
      .dcs_rsp_o      (dcs_rsp),
      .evict_valid_o  (dc_evict_valid),
      .evict_addr_o   (dc_evict_addr),
      .evict_set_o    (dc_evict_set),
      .dev_valid_i    (axidev_valid),
      .dev_req_i      (axidev_req),
      .dev_ready_o    (axidev_ready),
      .dev_rsp_valid_o(axidev_rsp_valid),
      .dev_rsp_o      (axidev_rsp),
      .aw_valid_o     (m_axi_d_awvalid_o),
      .aw_o           (d_aw),
      .aw_ready_i     (m_axi_d_awready_i),
      .w_valid_o      (m_axi_d_wvalid_o),
      .w_o            (d_w),
      .w_ready_i      (m_axi_d_wready_i),
      .b_valid_i      (m_axi_d_bvalid_i),
      .b_i            (d_b),
      .b_ready_o      (m_axi_d_bready_o),
      .ar_valid_o     (m_axi_d_arvalid_o),
      .ar_o           (d_ar),
      .ar_ready_i     (m_axi_d_arready_i),
      .r_valid_i      (m_axi_d_rvalid_i),
      .r_i            (d_r),
      .r_ready_o      (m_axi_d_rready_o),
      .timeout_limit_i(axi_timeout_limit),
      .timeout_force_i(inject.axi_d_timeout),
      .err_valid_o    (dc_err_valid),
      .err_o          (dc_err),
      .axi_err_valid_o(axi_d_err_valid),
      .axi_err_o      (axi_d_err),
      .perf_miss_o    (dc_miss),
      .inj_i          (inject),
      .inj_done_o     (dc_inject_done),
      .inj_tag_done_o (dc_tag_inject_done)
  );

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
  // Instruction side: I-cache and AXI4 instruction master (ib_iside). The timeout limit is
  // programmed in the fault collector; its injection register forces the next transaction's
  // timeout.
  // ---------------------------------------------------------------------------------------------
  ib_iside #(
      .Cfg       (Cfg),
      .imem_req_t(ib_imem_req_t),
      .mem_rsp_t (ib_mem_rsp_t),
      .ar_chan_t (axi_ax_t),
      .r_chan_t  (axi_r_t)
  ) u_iside (
      .clk_i            (clk_i),
      .rst_ni           (rst_core_n),
      .req_valid_i      (imem_valid && !fetch_itcm),
      .req_i            (imem_req),
      .req_dbl_i        (imem_dbl),
      .req_dbl_use_i    (imem_dbl_use),
      .req_deny_i       (imem_deny),
      .gnt_o            (ic_gnt),
      .dbl_gnt_o        (ic_dbl_gnt),
      .flush_i          (imem_flush),
      .rsp_valid_o      (ic_rsp_valid),
      .rsp_o            (ic_rsp),
      .rsp_hi_o         (ic_rsp_hi),
      .rsp_hi_valid_o   (ic_hi_valid),
      .idle_o           (ic_idle),
      .nonspec_i        (fetch_nonspec),
      .pmp_entry_i      (core_pmp_entry),
      .ctl_i            (cache_ctl),
      .pma_i            (pma),
      .busy_o           (ic_busy),
      .m_axi_i_arid_o   (m_axi_i_arid_o),
      .m_axi_i_araddr_o (m_axi_i_araddr_o),
      .m_axi_i_arlen_o  (m_axi_i_arlen_o),
      .m_axi_i_arsize_o (m_axi_i_arsize_o),
      .m_axi_i_arburst_o(m_axi_i_arburst_o),
      .m_axi_i_arlock_o (m_axi_i_arlock_o),
      .m_axi_i_arcache_o(m_axi_i_arcache_o),
      .m_axi_i_arprot_o (m_axi_i_arprot_o),
      .m_axi_i_arqos_o  (m_axi_i_arqos_o),
      .m_axi_i_arvalid_o(m_axi_i_arvalid_o),
      .m_axi_i_arready_i(m_axi_i_arready_i),
      .m_axi_i_rid_i    (m_axi_i_rid_i),
      .m_axi_i_rdata_i  (m_axi_i_rdata_i),
      .m_axi_i_rresp_i  (m_axi_i_rresp_i),
      .m_axi_i_rlast_i  (m_axi_i_rlast_i),
      .m_axi_i_rvalid_i (m_axi_i_rvalid_i),
      .m_axi_i_rready_o (m_axi_i_rready_o),
      .timeout_limit_i  (axi_timeout_limit),
      .timeout_force_i  (inject.axi_i_timeout),
      .ic_err_valid_o   (ic_err_valid),
      .ic_err_o         (ic_err),
      .axi_err_valid_o  (axi_i_err_valid),
      .axi_err_o        (axi_i_err),
      .perf_miss_o      (ic_perf_miss),
      .perf_fill_wait_o (ic_perf_fill_wait),
      .inject_arm_i     (inject.ic_tag_arm),
      .inject_done_o    (ic_inject_done)
  );

  // ---------------------------------------------------------------------------------------------
  // Units not built yet: idle outputs
  // ---------------------------------------------------------------------------------------------
  // Inputs not used: the APB protection bits, retirement fields the fault collector does not
  // Inputs not used: retirement fields the fault collector does not read, pages without a unit,
  // cache-control fields the caches take from other nets.
  logic unused_inputs;
  assign unused_inputs   = ^{retire, lpage_valid, lpage_req, cache_ctl};

  // Lockstep page and compare taps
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
  // ---------------------------------------------------------------------------------------------
  // Run-control debug: the debug registers (free-running core clock, debug reset), reached from
  // the shell's APB crossing, so the registers survive a core reset and answer while the core
  // clock is gated.
  // ---------------------------------------------------------------------------------------------
  // Trace registers through the debug unit, and the trace chains of the triggers
  logic         trc_dbg_valid;
  ib_reg_req_t  trc_dbg_req;
  ib_reg_rsp_t  trc_dbg_rsp;
  ib_trig_cfg_t trc_trig_cfg;  // trigger configuration with the trace chains
  ib_trig_hit_t trc_trig_fire;  // trace chains that fired (HIT)

  ib_dbg_regs #(
      .Cfg(Cfg)
  ) u_dbg_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_dbg_core_n),
      .core_rst_ni    (rst_core_n),
      .req_valid_i    (dbg_req_valid_i),
      .req_i          (dbg_req_i),
      .req_ready_o    (dbg_req_ready_o),
      .rsp_valid_o    (dbg_rsp_valid_o),
      .rsp_o          (dbg_rsp_o),
      .rsp_ready_i    (dbg_rsp_ready_i),
      .core_up_o      (dbg_core_up_o),
      .ctrl_o         (dbg_ctrl),
      .sts_i          (dbg_sts),
      .abs_cmd_o      (dbg_abs_cmd),
      .abs_rsp_i      (dbg_abs_rsp),
      .trig_cfg_o     (dbg_trig_cfg),
      .trig_fire_i    (dbg_trig_fire),
      .trc_valid_o    (trc_dbg_valid),
      .trc_req_o      (trc_dbg_req),
      .trc_rsp_i      (trc_dbg_rsp),
      .trc_trig_cfg_o (trc_trig_cfg),
      .trc_trig_fire_i(trc_trig_fire)
  );

  // ---------------------------------------------------------------------------------------------
  // Instruction trace: retirement port to the trace buffer; registers in the debug unit's map
  // and in the core-local page LPAGE_TRACE. Free-running core clock and debug reset, like the
  // debug registers, so a trace survives a core reset.
  // ---------------------------------------------------------------------------------------------
  ib_trace #(
      .Cfg(Cfg)
  ) u_trace (
      .clk_i      (clk_i),
      .rst_ni     (rst_dbg_core_n),
      .retire_i   (retire),
      .core_up_i  (dbg_core_up_o),
      .dbg_sts_i  (dbg_sts),
      .trig_cfg_i (trc_trig_cfg),
      .trig_fire_o(trc_trig_fire),
      .dbg_valid_i(trc_dbg_valid),
      .dbg_req_i  (trc_dbg_req),
      .dbg_rsp_o  (trc_dbg_rsp),
      .loc_valid_i(lpage_valid[LPAGE_TRACE]),
      .loc_req_i  (lpage_req),
      .loc_rsp_o  (trace_page_rsp)
  );

  // Fetch request as a TCM read of the 64-bit block.
  function automatic ib_tcm_req_t fetch_req(ib_imem_req_t req);
    ib_tcm_req_t r;
    r      = '0;
    r.addr = req.addr;
    r.user = req.user;
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The ITCM and the I-cache never answer in the same cycle.
  a_fetch_rsp_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_core_n) !(itcm_f_rsp_valid && ic_rsp_valid));
  // Only stores to the TCMs and to AXI memory enter the store buffer.
  a_drain_target :
  assert property (@(posedge clk_i) disable iff (!rst_core_n)
    drain_valid |-> (drain_itcm || drain_dtcm || drain_dc));
`endif

endmodule : ib_complex
