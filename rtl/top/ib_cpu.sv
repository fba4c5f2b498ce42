// ib_cpu: the core with its memory side, on the core clock: the pipeline (ib_core) behind its
//   clock gate (ib_core_clk_ctl), the TCM subsystem (ib_tcm_sub: ITCM and DTCM with their RAMs,
//   AXI4 slave into the TCMs, scrubbers, TCM page), the instruction side (ib_iside: I-cache and
//   AXI4 instruction master) and the data side (ib_dside: D-cache, uncached and AXI device
//   paths, AXI4 data master), with the routing of the fetch port and of the store-buffer drain
//   between them. With CohPorts (the cluster) the I-side and D-side L1 have their coherent
//   channels as ports (ic_coh_*, dc_coh_*) instead of the AXI4 masters, which are then driven
//   inactive; the unused port set is tied off by the instantiating module.
// Latency: that of the units (their chapters); the routing adds no register. The boot address
//   is registered until fetch is enabled, so the first fetch address comes from a register.
// Handshakes: AXI4 valid/ready on every channel (the data master and the slave as channel
//   structs, the instruction master as pins); the core's device port valid/ready with its answer
//   one or more cycles later; the TCM page answers in the cycle of its request. Fetch responses
//   stay in order across the ITCM and the I-cache (an ITCM request is granted only while the
//   I-cache holds none, or in a flush cycle).
// Combinational paths from inputs to outputs: those of the units; the routing adds the fetch
//   grant and the drain grant muxes (from the requests' regions).
`include "ib_axi_typedef.svh"
`include "ib_coh_typedef.svh"

module ib_cpu
  import ib_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_abs_pkg::*;
  import ib_dbg_trig_pkg::*;
#(
    parameter  ib_cfg_t     Cfg        = IbCfgDefault,
    parameter  type         ax_chan_t  = `IB_AXI_AX_T(Cfg.AxiIdWidth),
    parameter  type         w_chan_t   = `IB_AXI_W_T(Cfg.AxiDataWidth),
    parameter  type         b_chan_t   = `IB_AXI_B_T(Cfg.AxiIdWidth),
    parameter  type         r_chan_t   = `IB_AXI_R_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    // Coherent L1 ports instead of the AXI4 masters (the two-core cluster)
    parameter  bit          CohPorts   = 1'b0,
    // Coherent channel payloads (ib_coh_typedef.svh): requester IDs Cfg.AxiIdWidth, snoop IDs
    // of any width, data Cfg.AxiDataWidth
    parameter  type         coh_req_t  = `IB_COH_REQ_T(Cfg.AxiIdWidth),
    parameter  type         coh_wdat_t = `IB_COH_WDAT_T(Cfg.AxiDataWidth),
    parameter  type         coh_rsp_t  = `IB_COH_RSP_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    parameter  type         coh_snp_t  = `IB_COH_SNP_T(4),
    parameter  type         coh_srsp_t = `IB_COH_SRSP_T(4, Cfg.AxiDataWidth),
    parameter  type         coh_ack_t  = `IB_COH_ACK_T(Cfg.AxiIdWidth),
    localparam int unsigned AxiDw      = Cfg.AxiDataWidth,
    localparam int unsigned AxiIw      = Cfg.AxiIdWidth
) (
    // Clock (free-running; the core's is gated here) and core reset
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Static configuration; fetch enable synchronized by the shell
    input  logic           [             31:0] hart_id_i,
    input  logic           [             31:0] boot_addr_i,
    input  logic                               fetch_enable_i,
    // AXI4 instruction master (read only)
    output logic           [        AxiIw-1:0] m_axi_i_arid_o,
    output logic           [             31:0] m_axi_i_araddr_o,
    output logic           [              7:0] m_axi_i_arlen_o,
    output logic           [              2:0] m_axi_i_arsize_o,
    output logic           [              1:0] m_axi_i_arburst_o,
    output logic                               m_axi_i_arlock_o,
    output logic           [              3:0] m_axi_i_arcache_o,
    output logic           [              2:0] m_axi_i_arprot_o,
    output logic           [              3:0] m_axi_i_arqos_o,
    output logic                               m_axi_i_arvalid_o,
    input  logic                               m_axi_i_arready_i,
    input  logic           [        AxiIw-1:0] m_axi_i_rid_i,
    input  logic           [        AxiDw-1:0] m_axi_i_rdata_i,
    input  logic           [              1:0] m_axi_i_rresp_i,
    input  logic                               m_axi_i_rlast_i,
    input  logic                               m_axi_i_rvalid_i,
    output logic                               m_axi_i_rready_o,
    // AXI4 data master (channel structs)
    output logic                               d_aw_valid_o,
    output ax_chan_t                           d_aw_o,
    input  logic                               d_aw_ready_i,
    output logic                               d_w_valid_o,
    output w_chan_t                            d_w_o,
    input  logic                               d_w_ready_i,
    input  logic                               d_b_valid_i,
    input  b_chan_t                            d_b_i,
    output logic                               d_b_ready_o,
    output logic                               d_ar_valid_o,
    output ax_chan_t                           d_ar_o,
    input  logic                               d_ar_ready_i,
    input  logic                               d_r_valid_i,
    input  r_chan_t                            d_r_i,
    output logic                               d_r_ready_o,
    // Coherent L1 ports (CohPorts; doc/coherence.rst): I-side request and response, D-side
    // request, request data, response, snoop, snoop response, completion acknowledge
    output logic                               ic_coh_req_valid_o,
    output coh_req_t                           ic_coh_req_o,
    input  logic                               ic_coh_req_ready_i,
    input  logic                               ic_coh_rsp_valid_i,
    input  coh_rsp_t                           ic_coh_rsp_i,
    output logic                               ic_coh_rsp_ready_o,
    output logic                               dc_coh_req_valid_o,
    output coh_req_t                           dc_coh_req_o,
    input  logic                               dc_coh_req_ready_i,
    output logic                               dc_coh_wdat_valid_o,
    output coh_wdat_t                          dc_coh_wdat_o,
    input  logic                               dc_coh_wdat_ready_i,
    input  logic                               dc_coh_rsp_valid_i,
    input  coh_rsp_t                           dc_coh_rsp_i,
    output logic                               dc_coh_rsp_ready_o,
    input  logic                               dc_coh_snp_valid_i,
    input  coh_snp_t                           dc_coh_snp_i,
    output logic                               dc_coh_snp_ready_o,
    output logic                               dc_coh_srsp_valid_o,
    output coh_srsp_t                          dc_coh_srsp_o,
    input  logic                               dc_coh_srsp_ready_i,
    output logic                               dc_coh_ack_valid_o,
    output coh_ack_t                           dc_coh_ack_o,
    input  logic                               dc_coh_ack_ready_i,
    // AXI4 slave into ITCM and DTCM (channel structs)
    input  logic                               s_aw_valid_i,
    input  ax_chan_t                           s_aw_i,
    output logic                               s_aw_ready_o,
    input  logic                               s_w_valid_i,
    input  w_chan_t                            s_w_i,
    output logic                               s_w_ready_o,
    output logic                               s_b_valid_o,
    output b_chan_t                            s_b_o,
    input  logic                               s_b_ready_i,
    input  logic                               s_ar_valid_i,
    input  ax_chan_t                           s_ar_i,
    output logic                               s_ar_ready_o,
    output logic                               s_r_valid_o,
    output r_chan_t                            s_r_o,
    input  logic                               s_r_ready_i,
    // Device port of the core (to the device bridge) and the bridge's AXI device accesses
    output logic                               dev_valid_o,
    output ib_dev_req_t                        dev_req_o,
    input  logic                               dev_ready_i,
    input  logic                               dev_rsp_valid_i,
    input  ib_dev_rsp_t                        dev_rsp_i,
    input  logic                               axidev_valid_i,
    input  ib_dev_req_t                        axidev_req_i,
    output logic                               axidev_ready_o,
    output logic                               axidev_rsp_valid_o,
    output ib_dev_rsp_t                        axidev_rsp_o,
    // Interrupt lines of the core (interrupt controller, timer, NMI) and the machine time
    input  ib_irq_t                            irq_i,
    input  logic           [             63:0] mtime_i,
    // Retirement port, FP completion records, trap entries and MRET (interrupt controller)
    output ib_retire_t     [              1:0] retire_o,
    output ib_fp_done_t                        fp_done_o,
    output logic                               irq_ack_o,
    output logic           [              6:0] irq_ack_id_o,
    output logic           [              4:0] irq_ack_cause_o,
    output logic                               nmi_ack_o,
    output logic                               exc_ack_o,
    output logic                               mret_o,
    output logic                               wfi_o,                // the core waits in WFI
    // Run-control debug: control levels, debug-mode state, abstract command, triggers
    input  ib_dbg_ctrl_t                       dbg_ctrl_i,
    output ib_dbg_sts_t                        dbg_sts_o,
    input  ib_abs_cmd_t                        dbg_abs_cmd_i,
    output ib_abs_rsp_t                        dbg_abs_rsp_o,
    input  ib_trig_cfg_t                       dbg_trig_cfg_i,
    output ib_trig_hit_t                       dbg_trig_fire_o,
    // Memory attribute regions and the exclusive retry limit (page LPAGE_MEM)
    input  ib_pma_t                            pma_i,
    input  logic           [              7:0] excl_retry_i,
    output logic                               excl_fail_o,          // exclusive write failed
    // TCM configuration page
    input  logic                               tcm_page_valid_i,
    input  ib_reg_req_t                        tcm_page_req_i,
    output ib_reg_rsp_t                        tcm_page_rsp_o,
    // Error events for the fault collector, bus timeout limit, error injection
    output logic           [ IbErrTcmDets-1:0] itcm_err_valid_o,
    output ib_err_event_t  [ IbErrTcmDets-1:0] itcm_err_o,
    output logic           [ IbErrTcmDets-1:0] dtcm_err_valid_o,
    output ib_err_event_t  [ IbErrTcmDets-1:0] dtcm_err_o,
    output logic           [  IbErrIcDets-1:0] ic_err_valid_o,
    output ib_err_event_t  [  IbErrIcDets-1:0] ic_err_o,
    output logic           [IbErrAxiIDets-1:0] axi_i_err_valid_o,
    output ib_err_event_t  [IbErrAxiIDets-1:0] axi_i_err_o,
    output logic           [  IbErrDcDets-1:0] dc_err_valid_o,
    output ib_err_event_t  [  IbErrDcDets-1:0] dc_err_o,
    output logic           [IbErrAxiDDets-1:0] axi_d_err_valid_o,
    output ib_err_event_t  [IbErrAxiDDets-1:0] axi_d_err_o,
    input  logic           [             31:0] axi_timeout_limit_i,
    input  ib_inject_t                         inject_i,
    output ib_inject_ack_t                     inject_ack_o
);

  typedef ib_dcache_pkg::dcs_req_t dcs_req_t;
  typedef ib_dcache_pkg::dcs_rsp_t dcs_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Boot address: static from reset on; registered so that the first fetch address comes from a
  // register (fetch enable is synchronized in the shell).
  // ---------------------------------------------------------------------------------------------
  logic [31:0] boot_addr_q;

  // Datapath: loaded until fetch is enabled, then held.
  always_ff @(posedge clk_i) begin
    if (!fetch_enable_i) begin
      boot_addr_q <= boot_addr_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Core
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PmpW = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1;
  typedef ib_pmp_pkg::ib_pmp_entry_t [PmpW-1:0] pmp_entries_t;
  typedef logic [ib_dcache_pkg::dc_row_addr_w(Cfg)-1:0] dc_row_addr_t;  // D-cache set and row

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
  logic                 dc_spec;  // the D-cache read without the EX advance
  dc_row_addr_t         dc_row_addr;  // its set and row (early)
  ib_tcm_req_t          dc_req;
  logic                 dc_rsp_valid;
  ib_mem_rsp_t          dc_rsp;
  logic                 drain_valid;
  ib_tcm_req_t          drain_req;
  logic                 drain_gnt;
  logic                 dma_wr_valid;
  ib_dma_wr_t           dma_wr;
  // WFI: core clock gating; debug halt request (a level of the debug registers)
  logic                 clk_core;
  logic                 core_sleep;
  logic                 core_req_active;
  logic                 dbg_halt_req;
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
  logic                 dc_wr_idle;  // every drained store performed (FENCE)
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
      .Cfg          (Cfg),
      .dc_row_addr_t(dc_row_addr_t)
  ) u_core (
      .clk_i           (clk_core),
      .rst_ni          (rst_ni),
      .hart_id_i       (hart_id_i),
      .boot_addr_i     (boot_addr_q),
      .fetch_enable_i  (fetch_enable_i),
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
      .dc_spec_o       (dc_spec),
      .dc_row_addr_o   (dc_row_addr),
      .dc_req_o        (dc_req),
      .dc_gnt_i        (dc_gnt),
      .dc_rsp_valid_i  (dc_rsp_valid),
      .dc_rsp_i        (dc_rsp),
      .drain_valid_o   (drain_valid),
      .drain_req_o     (drain_req),
      .drain_gnt_i     (drain_gnt),
      .dev_valid_o     (dev_valid_o),
      .dev_req_o       (dev_req_o),
      .dev_ready_i     (dev_ready_i),
      .dev_rsp_valid_i (dev_rsp_valid_i),
      .dev_rsp_i       (dev_rsp_i),
      .dma_wr_valid_i  (dma_wr_valid),
      .dma_wr_i        (dma_wr),
      .irq_i           (irq_i),
      .mtime_i         (mtime_i),
      .retire_o        (retire_o),
      .fp_done_o       (fp_done_o),
      .irq_ack_o       (irq_ack_o),
      .irq_ack_id_o    (irq_ack_id_o),
      .irq_ack_cause_o (irq_ack_cause_o),
      .nmi_ack_o       (nmi_ack_o),
      .mret_o          (mret_o),
      .cache_ctl_o     (cache_ctl),
      .cache_sts_i     (cache_sts),
      .exc_ack_o       (exc_ack_o),
      .dbg_halt_req_i  (dbg_halt_req),
      .sleep_o         (core_sleep),
      .wfi_o           (wfi_o),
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
      .dbg_ctrl_i      (dbg_ctrl_i),
      .dbg_sts_o       (dbg_sts_o),
      .dc_live_o       (dc_live),
      .dc_oldest_o     (dc_oldest),
      .dbg_abs_cmd_i   (dbg_abs_cmd_i),
      .dbg_abs_rsp_o   (dbg_abs_rsp_o),
      .imem_dbl_o      (imem_dbl),
      .imem_dbl_use_o  (imem_dbl_use),
      .imem_dbl_gnt_i  (imem_dbl_gnt),
      .imem_rsp_hi_i   (imem_rsp_hi),
      .imem_hi_valid_i (imem_hi_valid),
      .dbg_trig_cfg_i  (dbg_trig_cfg_i),
      .dbg_trig_fire_o (dbg_trig_fire_o),
      .itcm_rd_drop_o  (itcm_d_rd_drop),
      .dtcm_rd_drop_o  (dtcm_d_rd_drop),
      .itcm_stale_i    (itcm_d_stale),
      .dtcm_stale_i    (dtcm_d_stale),
      .imem_deny_o     (imem_deny),
      .fetch_nonspec_o (fetch_nonspec),
      .pmp_entry_o     (core_pmp_entry)
  );

  assign dbg_halt_req = dbg_ctrl_i.halt_req;

  // Core clock: stopped in the WFI wait state once the core is idle. The interrupt controller,
  // timer, synchronizers, TCMs, AXI slave, device bridge and core-local block stay on clk_i.
  // An I-cache request still to be answered keeps the clock too: the response must reach fetch.
  // So does the D-cache while it holds a read, a sequenced operation or a drained store of the
  // core (its answers and its eviction pulses must reach the LSU).
  assign core_req_active = imem_valid || itcm_d_valid || dtcm_d_valid || dc_valid
                        || drain_valid || dev_valid_o || !ic_idle || dcs_valid || !dc_core_idle;

  /* verilator lint_off PINCONNECTEMPTY */
  ib_core_clk_ctl #(
      .Cfg(Cfg)
  ) u_core_clk_ctl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (1'b0),
      .sleep_i       (core_sleep),
      .req_active_i  (core_req_active),
      .irq_i         (irq_i),
      .dbg_halt_req_i(dbg_halt_req),
      .dma_wr_valid_i(dma_wr_valid),
      .clk_core_o    (clk_core),
      .gated_o       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
  // Error injection: every target (TCMs, I-cache tags, D-cache data and tags) answers its arm.
  // ---------------------------------------------------------------------------------------------
  logic itcm_inject_done;
  logic dtcm_inject_done;
  logic ic_inject_done;
  logic dc_inject_done;
  logic dc_tag_inject_done;

  always_comb begin
    inject_ack_o             = '0;
    inject_ack_o.itcm_done   = itcm_inject_done;
    inject_ack_o.dtcm_done   = dtcm_inject_done;
    inject_ack_o.ic_tag_done = ic_inject_done;
    inject_ack_o.dc_done     = dc_inject_done;
    inject_ack_o.dc_tag_done = dc_tag_inject_done;
  end

  // ---------------------------------------------------------------------------------------------
  // TCM subsystem: ITCM and DTCM with their RAMs, AXI4 slave port, scrubbers, TCM configuration
  // page (starvation limits, scrubbers).
  // ---------------------------------------------------------------------------------------------
  ib_tcm_sub #(
      .Cfg      (Cfg),
      .ax_chan_t(ax_chan_t),
      .w_chan_t (w_chan_t),
      .b_chan_t (b_chan_t),
      .r_chan_t (r_chan_t)
  ) u_tcm_sub (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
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
      .aw_valid_i        (s_aw_valid_i),
      .aw_i              (s_aw_i),
      .aw_ready_o        (s_aw_ready_o),
      .w_valid_i         (s_w_valid_i),
      .w_i               (s_w_i),
      .w_ready_o         (s_w_ready_o),
      .b_valid_o         (s_b_valid_o),
      .b_o               (s_b_o),
      .b_ready_i         (s_b_ready_i),
      .ar_valid_i        (s_ar_valid_i),
      .ar_i              (s_ar_i),
      .ar_ready_o        (s_ar_ready_o),
      .r_valid_o         (s_r_valid_o),
      .r_o               (s_r_o),
      .r_ready_i         (s_r_ready_i),
      .dma_wr_valid_o    (dma_wr_valid),
      .dma_wr_o          (dma_wr),
      .reg_valid_i       (tcm_page_valid_i),
      .reg_req_i         (tcm_page_req_i),
      .reg_rsp_o         (tcm_page_rsp_o),
      .itcm_err_valid_o  (itcm_err_valid_o),
      .itcm_err_o        (itcm_err_o),
      .dtcm_err_valid_o  (dtcm_err_valid_o),
      .dtcm_err_o        (dtcm_err_o),
      .itcm_inject_arm_i (inject_i.itcm_arm),
      .dtcm_inject_arm_i (inject_i.dtcm_arm),
      .inject_mask_i     (inject_i.flip_mask),
      .itcm_inject_done_o(itcm_inject_done),
      .dtcm_inject_done_o(dtcm_inject_done)
  );

  // ---------------------------------------------------------------------------------------------
  // Data side: D-cache, uncached and AXI device paths, AXI4 data master. The timeout limit is
  // programmed in the fault collector; its injection register forces the next transaction's
  // timeout.
  // ---------------------------------------------------------------------------------------------
  ib_dside #(
      .Cfg          (Cfg),
      .aw_chan_t    (ax_chan_t),
      .w_chan_t     (w_chan_t),
      .b_chan_t     (b_chan_t),
      .ar_chan_t    (ax_chan_t),
      .r_chan_t     (r_chan_t),
      .CohPorts     (CohPorts),
      .coh_req_t    (coh_req_t),
      .coh_wdat_t   (coh_wdat_t),
      .coh_rsp_t    (coh_rsp_t),
      .coh_snp_t    (coh_snp_t),
      .coh_srsp_t   (coh_srsp_t),
      .coh_ack_t    (coh_ack_t),
      .dc_row_addr_t(dc_row_addr_t)
  ) u_dside (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cache_ctl_i     (cache_ctl),
      .pma_i           (pma_i),
      .excl_retry_i    (excl_retry_i),
      .excl_fail_o     (excl_fail_o),
      .dc_busy_o       (dc_busy),
      .core_idle_o     (dc_core_idle),
      .wr_idle_o       (dc_wr_idle),
      .rd_valid_i      (dc_valid),
      .rd_spec_i       (dc_spec),
      .rd_row_addr_i   (dc_row_addr),
      .rd_req_i        (dc_req),
      .rd_gnt_o        (dc_gnt),
      .rd_rsp_valid_o  (dc_rsp_valid),
      .rd_rsp_o        (dc_rsp),
      .rd_deny_i       (dc_deny),
      .rd_live_i       (dc_live),
      .rd_oldest_i     (dc_oldest),
      .st_valid_i      (drain_valid && drain_dc),
      .st_req_i        (drain_req),
      .st_gnt_o        (dc_drain_gnt),
      .dcs_valid_i     (dcs_valid),
      .dcs_req_i       (dcs_req),
      .dcs_gnt_o       (dcs_gnt),
      .dcs_done_o      (dcs_done),
      .dcs_rsp_o       (dcs_rsp),
      .evict_valid_o   (dc_evict_valid),
      .evict_addr_o    (dc_evict_addr),
      .evict_set_o     (dc_evict_set),
      .dev_valid_i     (axidev_valid_i),
      .dev_req_i       (axidev_req_i),
      .dev_ready_o     (axidev_ready_o),
      .dev_rsp_valid_o (axidev_rsp_valid_o),
      .dev_rsp_o       (axidev_rsp_o),
      .aw_valid_o      (d_aw_valid_o),
      .aw_o            (d_aw_o),
      .aw_ready_i      (d_aw_ready_i),
      .w_valid_o       (d_w_valid_o),
      .w_o             (d_w_o),
      .w_ready_i       (d_w_ready_i),
      .b_valid_i       (d_b_valid_i),
      .b_i             (d_b_i),
      .b_ready_o       (d_b_ready_o),
      .ar_valid_o      (d_ar_valid_o),
      .ar_o            (d_ar_o),
      .ar_ready_i      (d_ar_ready_i),
      .r_valid_i       (d_r_valid_i),
      .r_i             (d_r_i),
      .r_ready_o       (d_r_ready_o),
      .timeout_limit_i (axi_timeout_limit_i),
      .timeout_force_i (inject_i.axi_d_timeout),
      .coh_req_valid_o (dc_coh_req_valid_o),
      .coh_req_o       (dc_coh_req_o),
      .coh_req_ready_i (dc_coh_req_ready_i),
      .coh_wdat_valid_o(dc_coh_wdat_valid_o),
      .coh_wdat_o      (dc_coh_wdat_o),
      .coh_wdat_ready_i(dc_coh_wdat_ready_i),
      .coh_rsp_valid_i (dc_coh_rsp_valid_i),
      .coh_rsp_i       (dc_coh_rsp_i),
      .coh_rsp_ready_o (dc_coh_rsp_ready_o),
      .coh_snp_valid_i (dc_coh_snp_valid_i),
      .coh_snp_i       (dc_coh_snp_i),
      .coh_snp_ready_o (dc_coh_snp_ready_o),
      .coh_srsp_valid_o(dc_coh_srsp_valid_o),
      .coh_srsp_o      (dc_coh_srsp_o),
      .coh_srsp_ready_i(dc_coh_srsp_ready_i),
      .coh_ack_valid_o (dc_coh_ack_valid_o),
      .coh_ack_o       (dc_coh_ack_o),
      .coh_ack_ready_i (dc_coh_ack_ready_i),
      .err_valid_o     (dc_err_valid_o),
      .err_o           (dc_err_o),
      .axi_err_valid_o (axi_d_err_valid_o),
      .axi_err_o       (axi_d_err_o),
      .perf_miss_o     (dc_miss),
      .inj_i           (inject_i),
      .inj_done_o      (dc_inject_done),
      .inj_tag_done_o  (dc_tag_inject_done)
  );

  // ---------------------------------------------------------------------------------------------
  // Instruction side: I-cache and AXI4 instruction master (ib_iside). The timeout limit is
  // programmed in the fault collector; its injection register forces the next transaction's
  // timeout.
  // ---------------------------------------------------------------------------------------------
  ib_iside #(
      .Cfg       (Cfg),
      .imem_req_t(ib_imem_req_t),
      .mem_rsp_t (ib_mem_rsp_t),
      .ar_chan_t (ax_chan_t),
      .r_chan_t  (r_chan_t),
      .CohPorts  (CohPorts),
      .coh_req_t (coh_req_t),
      .coh_rsp_t (coh_rsp_t)
  ) u_iside (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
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
      .pma_i            (pma_i),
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
      .coh_req_valid_o  (ic_coh_req_valid_o),
      .coh_req_o        (ic_coh_req_o),
      .coh_req_ready_i  (ic_coh_req_ready_i),
      .coh_rsp_valid_i  (ic_coh_rsp_valid_i),
      .coh_rsp_i        (ic_coh_rsp_i),
      .coh_rsp_ready_o  (ic_coh_rsp_ready_o),
      .timeout_limit_i  (axi_timeout_limit_i),
      .timeout_force_i  (inject_i.axi_i_timeout),
      .ic_err_valid_o   (ic_err_valid_o),
      .ic_err_o         (ic_err_o),
      .axi_err_valid_o  (axi_i_err_valid_o),
      .axi_err_o        (axi_i_err_o),
      .perf_miss_o      (ic_perf_miss),
      .perf_fill_wait_o (ic_perf_fill_wait),
      .inject_arm_i     (inject_i.ic_tag_arm),
      .inject_done_o    (ic_inject_done)
  );

  // Cache-control fields the caches take from other nets.
  logic unused_cache_ctl;
  assign unused_cache_ctl = ^cache_ctl;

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(itcm_f_rsp_valid && ic_rsp_valid));
  // Only stores to the TCMs and to AXI memory enter the store buffer.
  a_drain_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_valid |-> (drain_itcm || drain_dtcm || drain_dc));
`endif

endmodule : ib_cpu
