// ib_dside: data side of the core complex: the D-side L1 (ib_dcache_l1: the D-cache, its MSHRs,
//   write-back buffer and uncached and device path, with the coherent L1 interface of
//   doc/coherence.rst as its memory side) and, unless CohPorts, the bridge of that interface to
//   the AXI4 data master of a single core (ib_dcoh_axi_bridge).
// Function: connects the L1 to the bridge (CohPorts 0: AXI4 data master; the bridge grants every
//   refill Exclusive and never snoops; the coh_* ports are driven inactive) or to the coh_*
//   ports (CohPorts 1, the cluster: the AXI4 ports are driven inactive and no timeout is
//   detected here). The unused port set is tied off by the instantiating module.
// Latency: as ib_dcache_l1 and ib_dcoh_axi_bridge (no register of its own).
// Handshakes: LSU ports valid/gnt (read answers in order), device port valid/ready with a
//   one-cycle answer, AXI4 and coherent channels valid/ready.
`include "ib_axi_typedef.svh"
`include "ib_coh_typedef.svh"

module ib_dside
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter ib_cfg_t Cfg           = IbCfgDefault,
    parameter type     tcm_req_t     = ib_pkg::ib_tcm_req_t,
    parameter type     mem_rsp_t     = ib_pkg::ib_mem_rsp_t,
    parameter type     dev_req_t     = ib_pkg::ib_dev_req_t,
    parameter type     dev_rsp_t     = ib_pkg::ib_dev_rsp_t,
    parameter type     aw_chan_t     = `IB_AXI_AX_T(Cfg.AxiIdWidth),
    parameter type     w_chan_t      = `IB_AXI_W_T(Cfg.AxiDataWidth),
    parameter type     b_chan_t      = `IB_AXI_B_T(Cfg.AxiIdWidth),
    parameter type     ar_chan_t     = `IB_AXI_AX_T(Cfg.AxiIdWidth),
    parameter type     r_chan_t      = `IB_AXI_R_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    // Coherent ports instead of the AXI4 data master (the two-core cluster)
    parameter bit      CohPorts      = 1'b0,
    // Coherent channel payloads (ib_coh_typedef.svh): requester IDs Cfg.AxiIdWidth, snoop IDs
    // of any width (copied into the answer), data Cfg.AxiDataWidth
    parameter type     coh_req_t     = `IB_COH_REQ_T(Cfg.AxiIdWidth),
    parameter type     coh_wdat_t    = `IB_COH_WDAT_T(Cfg.AxiDataWidth),
    parameter type     coh_rsp_t     = `IB_COH_RSP_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    parameter type     coh_snp_t     = `IB_COH_SNP_T(4),
    parameter type     coh_srsp_t    = `IB_COH_SRSP_T(4, Cfg.AxiDataWidth),
    parameter type     coh_ack_t     = `IB_COH_ACK_T(Cfg.AxiIdWidth),
    // The read port's early set and row
    parameter type     dc_row_addr_t = ib_dcache_pkg::dc_row_addr_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Cache control
    input  ib_cache_ctl_t        cache_ctl_i,
    input  ib_pma_t              pma_i,             // memory attribute regions (non-cacheable)
    input  logic          [ 7:0] excl_retry_i,      // retries of an exclusive AMO
    output logic                 excl_fail_o,       // an exclusive write was answered OKAY
    output logic                 dc_busy_o,
    output logic                 core_idle_o,       // no core request or answer outstanding
    output logic                 wr_idle_o,         // every drained store performed (registered)
    // Read port (loads and LR to AXI memory)
    input  logic                 rd_valid_i,
    input  logic                 rd_spec_i,         // the read without the EX advance
    input  dc_row_addr_t         rd_row_addr_i,     // its set index and row (early)
    input  tcm_req_t             rd_req_i,
    output logic                 rd_gnt_o,
    output logic                 rd_rsp_valid_o,
    output mem_rsp_t             rd_rsp_o,
    input  logic                 rd_deny_i,         // the read in lookup is PMP-denied
    input  logic                 rd_live_i,         // the next read answered has a live uop
    input  logic                 rd_oldest_i,       // ... which is the oldest (uncached read)
    // Drain port (committed stores to AXI memory)
    input  logic                 st_valid_i,
    input  tcm_req_t             st_req_i,
    output logic                 st_gnt_o,
    // Sequenced port
    input  logic                 dcs_valid_i,
    input  dcs_req_t             dcs_req_i,
    output logic                 dcs_gnt_o,
    output logic                 dcs_done_o,
    output dcs_rsp_t             dcs_rsp_o,
    // Lines leaving the cache
    output logic                 evict_valid_o,
    output logic          [31:0] evict_addr_o,
    output logic                 evict_set_o,       // only the set is known (tag parity error)
    // AXI device accesses from the device bridge
    input  logic                 dev_valid_i,
    input  dev_req_t             dev_req_i,
    output logic                 dev_ready_o,
    output logic                 dev_rsp_valid_o,
    output dev_rsp_t             dev_rsp_o,
    // AXI4 data master
    output logic                 aw_valid_o,
    output aw_chan_t             aw_o,
    input  logic                 aw_ready_i,
    output logic                 w_valid_o,
    output w_chan_t              w_o,
    input  logic                 w_ready_i,
    input  logic                 b_valid_i,
    input  b_chan_t              b_i,
    output logic                 b_ready_o,
    output logic                 ar_valid_o,
    output ar_chan_t             ar_o,
    input  logic                 ar_ready_i,
    input  logic                 r_valid_i,
    input  r_chan_t              r_i,
    output logic                 r_ready_o,
    input  logic          [31:0] timeout_limit_i,
    input  logic                 timeout_force_i,   // injection: the next transaction expires
    // Coherent L1 interface (CohPorts; doc/coherence.rst): request, request data, response,
    // snoop, snoop response, completion acknowledge
    output logic                 coh_req_valid_o,
    output coh_req_t             coh_req_o,
    input  logic                 coh_req_ready_i,
    output logic                 coh_wdat_valid_o,
    output coh_wdat_t            coh_wdat_o,
    input  logic                 coh_wdat_ready_i,
    input  logic                 coh_rsp_valid_i,
    input  coh_rsp_t             coh_rsp_i,
    output logic                 coh_rsp_ready_o,
    input  logic                 coh_snp_valid_i,
    input  coh_snp_t             coh_snp_i,
    output logic                 coh_snp_ready_o,
    output logic                 coh_srsp_valid_o,
    output coh_srsp_t            coh_srsp_o,
    input  logic                 coh_srsp_ready_i,
    output logic                 coh_ack_valid_o,
    output coh_ack_t             coh_ack_o,
    input  logic                 coh_ack_ready_i,
    // Error events, one port per detector: D-cache (ESRC_DCACHE: lookup, write-back copy half 0
    // and 1) and data master (ESRC_AXI_D: MSHR 0, MSHR 1, uncached path, write-back); widths
    // IbErrDcDets and IbErrAxiDDets (checked)
    output logic          [ 2:0] err_valid_o,
    output ib_err_event_t [ 2:0] err_o,
    output logic          [ 3:0] axi_err_valid_o,
    output ib_err_event_t [ 3:0] axi_err_o,
    // Performance event: a miss allocated an MSHR
    output logic                 perf_miss_o,
    // Error injection (fault collector): dc_arm flips flip_mask over the next data word written,
    // dc_tag_arm forces a parity error on the next tag written; one-cycle done pulses
    input  ib_inject_t           inj_i,
    output logic                 inj_done_o,
    output logic                 inj_tag_done_o
);

  // Coherent L1 interface between the L1 and the bridge
  logic      req_valid;
  coh_req_t  req;
  logic      req_ready;
  logic      wdat_valid;
  coh_wdat_t wdat;
  logic      wdat_ready;
  logic      rsp_valid;
  coh_rsp_t  rsp;
  logic      rsp_ready;
  logic      rsp_timeout;
  logic      snp_valid;
  coh_snp_t  snp;
  logic      snp_ready;
  logic      srsp_valid;
  coh_srsp_t srsp;
  logic      srsp_ready;
  logic      ack_valid;
  coh_ack_t  ack;
  logic      ack_ready;

  ib_dcache_l1 #(
      .Cfg          (Cfg),
      .tcm_req_t    (tcm_req_t),
      .mem_rsp_t    (mem_rsp_t),
      .dev_req_t    (dev_req_t),
      .dev_rsp_t    (dev_rsp_t),
      .coh_req_t    (coh_req_t),
      .coh_wdat_t   (coh_wdat_t),
      .coh_rsp_t    (coh_rsp_t),
      .coh_snp_t    (coh_snp_t),
      .coh_srsp_t   (coh_srsp_t),
      .coh_ack_t    (coh_ack_t),
      .dc_row_addr_t(dc_row_addr_t)
  ) u_l1 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cache_ctl_i    (cache_ctl_i),
      .pma_i          (pma_i),
      .excl_retry_i   (excl_retry_i),
      .excl_fail_o    (excl_fail_o),
      .dc_busy_o      (dc_busy_o),
      .core_idle_o    (core_idle_o),
      .wr_idle_o      (wr_idle_o),
      .rd_valid_i     (rd_valid_i),
      .rd_spec_i      (rd_spec_i),
      .rd_row_addr_i  (rd_row_addr_i),
      .rd_req_i       (rd_req_i),
      .rd_gnt_o       (rd_gnt_o),
      .rd_rsp_valid_o (rd_rsp_valid_o),
      .rd_rsp_o       (rd_rsp_o),
      .rd_deny_i      (rd_deny_i),
      .rd_live_i      (rd_live_i),
      .rd_oldest_i    (rd_oldest_i),
      .st_valid_i     (st_valid_i),
      .st_req_i       (st_req_i),
      .st_gnt_o       (st_gnt_o),
      .dcs_valid_i    (dcs_valid_i),
      .dcs_req_i      (dcs_req_i),
      .dcs_gnt_o      (dcs_gnt_o),
      .dcs_done_o     (dcs_done_o),
      .dcs_rsp_o      (dcs_rsp_o),
      .evict_valid_o  (evict_valid_o),
      .evict_addr_o   (evict_addr_o),
      .evict_set_o    (evict_set_o),
      .dev_valid_i    (dev_valid_i),
      .dev_req_i      (dev_req_i),
      .dev_ready_o    (dev_ready_o),
      .dev_rsp_valid_o(dev_rsp_valid_o),
      .dev_rsp_o      (dev_rsp_o),
      .req_valid_o    (req_valid),
      .req_o          (req),
      .req_ready_i    (req_ready),
      .wdat_valid_o   (wdat_valid),
      .wdat_o         (wdat),
      .wdat_ready_i   (wdat_ready),
      .rsp_valid_i    (rsp_valid),
      .rsp_i          (rsp),
      .rsp_ready_o    (rsp_ready),
      .rsp_timeout_i  (rsp_timeout),
      .snp_valid_i    (snp_valid),
      .snp_i          (snp),
      .snp_ready_o    (snp_ready),
      .srsp_valid_o   (srsp_valid),
      .srsp_o         (srsp),
      .srsp_ready_i   (srsp_ready),
      .ack_valid_o    (ack_valid),
      .ack_o          (ack),
      .ack_ready_i    (ack_ready),
      .err_valid_o    (err_valid_o),
      .err_o          (err_o),
      .mem_err_valid_o(axi_err_valid_o),
      .mem_err_o      (axi_err_o),
      .perf_miss_o    (perf_miss_o),
      .inj_i          (inj_i),
      .inj_done_o     (inj_done_o),
      .inj_tag_done_o (inj_tag_done_o)
  );

  if (!CohPorts) begin : g_bridge
    // AXI4 data master of a single core; the coherent ports are not used.
    ib_dcoh_axi_bridge #(
        .Cfg       (Cfg),
        .coh_req_t (coh_req_t),
        .coh_wdat_t(coh_wdat_t),
        .coh_rsp_t (coh_rsp_t),
        .coh_snp_t (coh_snp_t),
        .coh_srsp_t(coh_srsp_t),
        .coh_ack_t (coh_ack_t),
        .aw_chan_t (aw_chan_t),
        .w_chan_t  (w_chan_t),
        .b_chan_t  (b_chan_t),
        .ar_chan_t (ar_chan_t),
        .r_chan_t  (r_chan_t)
    ) u_bridge (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .req_valid_i    (req_valid),
        .req_i          (req),
        .req_ready_o    (req_ready),
        .wdat_valid_i   (wdat_valid),
        .wdat_i         (wdat),
        .wdat_ready_o   (wdat_ready),
        .rsp_valid_o    (rsp_valid),
        .rsp_o          (rsp),
        .rsp_ready_i    (rsp_ready),
        .rsp_timeout_o  (rsp_timeout),
        .snp_valid_o    (snp_valid),
        .snp_o          (snp),
        .snp_ready_i    (snp_ready),
        .srsp_valid_i   (srsp_valid),
        .srsp_i         (srsp),
        .srsp_ready_o   (srsp_ready),
        .ack_valid_i    (ack_valid),
        .ack_i          (ack),
        .ack_ready_o    (ack_ready),
        .aw_valid_o     (aw_valid_o),
        .aw_o           (aw_o),
        .aw_ready_i     (aw_ready_i),
        .w_valid_o      (w_valid_o),
        .w_o            (w_o),
        .w_ready_i      (w_ready_i),
        .b_valid_i      (b_valid_i),
        .b_i            (b_i),
        .b_ready_o      (b_ready_o),
        .ar_valid_o     (ar_valid_o),
        .ar_o           (ar_o),
        .ar_ready_i     (ar_ready_i),
        .r_valid_i      (r_valid_i),
        .r_i            (r_i),
        .r_ready_o      (r_ready_o),
        .timeout_limit_i(timeout_limit_i),
        .timeout_force_i(timeout_force_i)
    );

    assign coh_req_valid_o  = 1'b0;
    assign coh_req_o        = '0;
    assign coh_wdat_valid_o = 1'b0;
    assign coh_wdat_o       = '0;
    assign coh_rsp_ready_o  = 1'b0;
    assign coh_snp_ready_o  = 1'b0;
    assign coh_srsp_valid_o = 1'b0;
    assign coh_srsp_o       = '0;
    assign coh_ack_valid_o  = 1'b0;
    assign coh_ack_o        = '0;

    logic unused_coh;
    assign unused_coh = ^{coh_req_ready_i, coh_wdat_ready_i, coh_rsp_valid_i, coh_rsp_i,
                          coh_snp_valid_i, coh_snp_i, coh_srsp_ready_i, coh_ack_ready_i};
  end else begin : g_coh
    // Coherent ports (the cluster's L2); the AXI4 data master is not used. Timeouts are
    // detected past the L2 (its AXI master), so no response is a timeout here.
    assign coh_req_valid_o  = req_valid;
    assign coh_req_o        = req;
    assign req_ready        = coh_req_ready_i;
    assign coh_wdat_valid_o = wdat_valid;
    assign coh_wdat_o       = wdat;
    assign wdat_ready       = coh_wdat_ready_i;
    assign rsp_valid        = coh_rsp_valid_i;
    assign rsp              = coh_rsp_i;
    assign coh_rsp_ready_o  = rsp_ready;
    assign rsp_timeout      = 1'b0;
    assign snp_valid        = coh_snp_valid_i;
    assign snp              = coh_snp_i;
    assign coh_snp_ready_o  = snp_ready;
    assign coh_srsp_valid_o = srsp_valid;
    assign coh_srsp_o       = srsp;
    assign srsp_ready       = coh_srsp_ready_i;
    assign coh_ack_valid_o  = ack_valid;
    assign coh_ack_o        = ack;
    assign ack_ready        = coh_ack_ready_i;

    assign aw_valid_o       = 1'b0;
    assign aw_o             = '0;
    assign w_valid_o        = 1'b0;
    assign w_o              = '0;
    assign b_ready_o        = 1'b0;
    assign ar_valid_o       = 1'b0;
    assign ar_o             = '0;
    assign r_ready_o        = 1'b0;

    logic unused_axi;
    assign unused_axi = ^{aw_ready_i, w_ready_i, b_valid_i, b_i, ar_ready_i, r_valid_i, r_i,
                          timeout_limit_i, timeout_force_i};
  end

endmodule : ib_dside
