// ib_l2: shared, inclusive, coherent L2 of the two-core cluster (doc/l2.rst).
// Function: serves both cores' coherent L1 ports (doc/coherence.rst) from two banks by line
//   address bit 5, each a pipeline of tag and directory lookup and data access; a directory
//   entry per line sends snoops only to holders; per-bank transaction tables serialize each
//   line; MSHRs read missing lines over the AXI4 master, a write-back buffer writes dirty
//   victims; ReadNoSnoop and WriteNoSnoop pass to the AXI master in each core's order.
// Latency: a line read that hits: its critical word on rsp_o 7 cycles after the request
//   handshake (port queue, P0 to P4, response queue, response register; doc/l2.rst).
// Handshakes: every coherent channel and every AXI channel valid/ready, payload held until
//   ready; rsp_ready_i and the L2's ack_ready_o are high in every cycle (coherence rule 4);
//   a maintenance operation is taken when ctl_op_valid_i and ctl_op_ready_o are both high.
`include "ib_axi_typedef.svh"
`include "ib_coh_typedef.svh"

module ib_l2
  import ib_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg         = IbCfgDefault,
    // Source codes of the error events (the cluster fault collector's sources for the L2)
    parameter  ib_err_src_e ErrSrcArray = ESRC_DCACHE,
    parameter  ib_err_src_e ErrSrcAxi   = ESRC_AXI_D,
    // Coherent channel payloads (ib_coh_typedef.svh): requester IDs L2ReqIdW, snoop IDs
    // L2SnpIdW, data Cfg.AxiDataWidth
    parameter  type         coh_req_t   = `IB_COH_REQ_T(L2ReqIdW),
    parameter  type         coh_wdat_t  = `IB_COH_WDAT_T(Cfg.AxiDataWidth),
    parameter  type         coh_rsp_t   = `IB_COH_RSP_T(L2ReqIdW, Cfg.AxiDataWidth),
    parameter  type         coh_snp_t   = `IB_COH_SNP_T(L2SnpIdW),
    parameter  type         coh_srsp_t  = `IB_COH_SRSP_T(L2SnpIdW, Cfg.AxiDataWidth),
    parameter  type         coh_ack_t   = `IB_COH_ACK_T(L2ReqIdW),
    // AXI4 master channels (ib_axi_typedef.svh): IDs L2AxiIdW, data Cfg.AxiDataWidth
    parameter  type         aw_chan_t   = `IB_AXI_AX_T(L2AxiIdW),
    parameter  type         w_chan_t    = `IB_AXI_W_T(Cfg.AxiDataWidth),
    parameter  type         b_chan_t    = `IB_AXI_B_T(L2AxiIdW),
    parameter  type         ar_chan_t   = `IB_AXI_AX_T(L2AxiIdW),
    parameter  type         r_chan_t    = `IB_AXI_R_T(L2AxiIdW, Cfg.AxiDataWidth),
    localparam int unsigned NC          = L2Cores
) (
    // Clock and reset
    input  logic                           clk_i,            // core clock
    input  logic                           rst_ni,           // asynchronous reset, active low
    // Coherent L1 ports, index c = core c: request (L1 to L2)
    input  logic           [       NC-1:0] req_valid_i,
    input  coh_req_t       [       NC-1:0] req_i,
    output logic           [       NC-1:0] req_ready_o,
    // ... request data (L1 to L2): WriteBack and WriteNoSnoop beats in request order
    input  logic           [       NC-1:0] wdat_valid_i,
    input  coh_wdat_t      [       NC-1:0] wdat_i,
    output logic           [       NC-1:0] wdat_ready_o,
    // ... response (L2 to L1): data beats and completions; the L1 is always ready
    output logic           [       NC-1:0] rsp_valid_o,
    output coh_rsp_t       [       NC-1:0] rsp_o,
    input  logic           [       NC-1:0] rsp_ready_i,
    // ... snoop (L2 to L1)
    output logic           [       NC-1:0] snp_valid_o,
    output coh_snp_t       [       NC-1:0] snp_o,
    input  logic           [       NC-1:0] snp_ready_i,
    // ... snoop response (L1 to L2): never waits for the request channels
    input  logic           [       NC-1:0] srsp_valid_i,
    input  coh_srsp_t      [       NC-1:0] srsp_i,
    output logic           [       NC-1:0] srsp_ready_o,
    // ... completion acknowledge (L1 to L2): the L2 is always ready
    input  logic           [       NC-1:0] ack_valid_i,
    input  coh_ack_t       [       NC-1:0] ack_i,
    output logic           [       NC-1:0] ack_ready_o,
    // AXI4 master (8-bit IDs, see ib_l2_pkg)
    output logic                           aw_valid_o,
    output aw_chan_t                       aw_o,
    input  logic                           aw_ready_i,
    output logic                           w_valid_o,
    output w_chan_t                        w_o,
    input  logic                           w_ready_i,
    input  logic                           b_valid_i,
    input  b_chan_t                        b_i,
    output logic                           b_ready_o,
    output logic                           ar_valid_o,
    output ar_chan_t                       ar_o,
    input  logic                           ar_ready_i,
    input  logic                           r_valid_i,
    input  r_chan_t                        r_i,
    output logic                           r_ready_o,
    // Control (cluster register block)
    input  logic                           ctl_en_i,         // L2 enabled (doc/l2.rst)
    input  logic                           ctl_op_valid_i,   // start a maintenance operation
    output logic                           ctl_op_ready_o,   // operation taken (not busy)
    input  l2_op_e                         ctl_op_i,         // invalidate, clean or flush
    input  logic                           ctl_op_all_i,     // every line (else ctl_op_addr_i)
    input  logic           [         31:0] ctl_op_addr_i,    // byte address of the line
    output logic                           ctl_busy_o,       // an operation is running
    // Timeouts of the AXI master (per ID, the fault collector's rules)
    input  logic           [         31:0] timeout_limit_i,  // cycles without progress; 0 off
    // Error injection (cluster register block)
    input  l2_inject_t                     inj_i,
    output l2_inject_ack_t                 inj_ack_o,
    // Error events toward the cluster fault collector, one port per detector (ib_l2_pkg)
    output logic           [L2ErrDets-1:0] err_valid_o,
    output ib_err_event_t  [L2ErrDets-1:0] err_o,
    // Event-counter pulses
    output l2_perf_t                       perf_o
);

  localparam int unsigned M = Cfg.L2Mshrs;
  localparam int unsigned W = L2WbbEntries;
  localparam int unsigned Ways = Cfg.L2Ways;
  localparam int unsigned IdxW = l2_index_w(Cfg);
  localparam int unsigned TagW = l2_tag_w(Cfg);
  localparam int unsigned WbW = $clog2(L2WbbEntries);
  localparam int unsigned Dw = Cfg.AxiDataWidth;

  // Elaboration checks of the configuration.
  if (Cfg.CacheLineBytes != L2LineBytes) begin : g_chk_line
    $error("ib_l2: CacheLineBytes must be 32");
  end
  if (Cfg.AxiIdWidth != 4) begin : g_chk_id
    $error("ib_l2: AxiIdWidth must be 4");
  end
  if (Dw != 32 && Dw != 64) begin : g_chk_dw
    $error("ib_l2: AxiDataWidth must be 32 or 64");
  end
  if (M < 1 || M > 8) begin : g_chk_m
    $error("ib_l2: L2Mshrs must be 1 to 8");
  end
  if (Ways < 2 || Ways > 8 || (Ways & (Ways - 1)) != 0) begin : g_chk_ways
    $error("ib_l2: L2Ways must be 2, 4 or 8");
  end
  if (l2_sets(Cfg) < 2 || (l2_sets(Cfg) & (l2_sets(Cfg) - 1)) != 0) begin : g_chk_sets
    $error("ib_l2: L2Bytes / (L2Ways * 64) must be a power of two of at least 2");
  end
  if ($bits(coh_req_t) != $bits(`IB_COH_REQ_T(L2ReqIdW))) begin : g_chk_req
    $error("ib_l2: coh_req_t must have L2ReqIdW-bit IDs");
  end
  if ($bits(coh_snp_t) != $bits(`IB_COH_SNP_T(L2SnpIdW))) begin : g_chk_snp
    $error("ib_l2: coh_snp_t must have L2SnpIdW-bit IDs");
  end
  if ($bits(ar_chan_t) != $bits(`IB_AXI_AX_T(L2AxiIdW))) begin : g_chk_axi
    $error("ib_l2: the AXI channels must have L2AxiIdW-bit IDs");
  end

  // ---------------------------------------------------------------------------------------------
  // Core ports
  // ---------------------------------------------------------------------------------------------
  logic      [NC-1:0][L2Banks-1:0] p_breq_valid;
  l2_breq_t  [NC-1:0]              p_breq;
  logic      [NC-1:0][L2Banks-1:0] p_breq_ready;
  logic      [NC-1:0]              ns_valid;
  l2_nsreq_t [NC-1:0]              ns;
  logic      [NC-1:0]              ns_ready;
  logic      [NC-1:0]              nsw_valid;
  l2_nsw_t   [NC-1:0]              nsw;
  logic      [NC-1:0]              nsw_ready;

  for (genvar c = 0; c < NC; c++) begin : g_port
    ib_l2_port #(
        .Cfg       (Cfg),
        .Core      (c),
        .coh_req_t (coh_req_t),
        .coh_wdat_t(coh_wdat_t)
    ) u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .en_i        (ctl_en_i),
        .req_valid_i (req_valid_i[c]),
        .req_i       (req_i[c]),
        .req_ready_o (req_ready_o[c]),
        .wdat_valid_i(wdat_valid_i[c]),
        .wdat_i      (wdat_i[c]),
        .wdat_ready_o(wdat_ready_o[c]),
        .breq_valid_o(p_breq_valid[c]),
        .breq_o      (p_breq[c]),
        .breq_ready_i(p_breq_ready[c]),
        .ns_valid_o  (ns_valid[c]),
        .ns_o        (ns[c]),
        .ns_ready_i  (ns_ready[c]),
        .nsw_valid_o (nsw_valid[c]),
        .nsw_o       (nsw[c]),
        .nsw_ready_i (nsw_ready[c])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Banks, with the shared MSHRs and write-back buffer
  // ---------------------------------------------------------------------------------------------
  logic          [L2Banks-1:0]                         mshr_avail;
  logic          [L2Banks-1:0]                         mshr_alloc;
  logic          [L2Banks-1:0][        31:0]           mshr_addr;
  logic          [L2Banks-1:0][ L2TtabW-1:0]           mshr_idx;
  logic          [L2Banks-1:0]                         fill_valid;
  l2_fill_t      [L2Banks-1:0]                         fill;
  logic          [L2Banks-1:0]                         fill_ready;
  logic          [L2Banks-1:0]                         wbb_avail;
  logic          [L2Banks-1:0]                         wbb_alloc;
  logic          [L2Banks-1:0][        31:5]           wbb_line;
  logic          [L2Banks-1:0][     WbW-1:0]           wbb_slot;
  logic          [L2Banks-1:0]                         wbb_dvalid;
  logic          [L2Banks-1:0][     WbW-1:0]           wbb_dslot;
  logic          [L2Banks-1:0][ L2LineW-1:0]           wbb_dline;
  logic          [L2Banks-1:0]                         wbb_dbad;
  logic          [      W-1:0]                         wbb_valid;
  logic          [      W-1:0][        31:5]           wbb_lines;
  logic          [      W-1:0][ L2LineW-1:0]           wbb_data;
  logic          [      W-1:0]                         wbb_aw_req;
  logic          [      W-1:0]                         wbb_aw_gnt;
  logic          [      W-1:0]                         wbb_done;
  logic          [L2Banks-1:0][      NC-1:0]           sq_valid;
  l2_snpq_t      [L2Banks-1:0][      NC-1:0]           sq;
  logic          [L2Banks-1:0][      NC-1:0]           sq_gnt;
  logic          [     NC-1:0][ L2Banks-1:0]           ans_valid;
  l2_sans_t      [     NC-1:0]                         ans;
  logic          [L2Banks-1:0][      NC-1:0]           ack_hit;
  logic          [L2Banks-1:0][      NC-1:0]           rb_valid;
  l2_beat_t      [L2Banks-1:0][      NC-1:0]           rb;
  logic          [L2Banks-1:0][      NC-1:0]           rb_ready;
  logic          [L2Banks-1:0]                         init_busy;
  logic          [L2Banks-1:0]                         ctl_rq_valid;
  l2_breq_t                                            ctl_rq;
  logic          [L2Banks-1:0]                         ctl_rq_ready;
  logic          [L2Banks-1:0]                         ctl_done;
  logic          [L2Banks-1:0]                         tagrd_valid;
  logic          [   IdxW-1:0]                         tagrd_set;
  logic          [L2Banks-1:0]                         tagrd_ready;
  logic          [L2Banks-1:0]                         tagrd_done;
  logic          [L2Banks-1:0][    Ways-1:0]           tagrd_vmask;
  logic          [L2Banks-1:0][    Ways-1:0][TagW-1:0] tagrd_tag;
  logic          [L2Banks-1:0]                         inj_data_arm;
  logic          [L2Banks-1:0]                         inj_tag_arm;
  logic          [L2Banks-1:0]                         inj_data_done;
  logic          [L2Banks-1:0]                         inj_tag_done;
  logic          [L2Banks-1:0][         1:0]           bank_err_valid;
  ib_err_event_t [L2Banks-1:0][         1:0]           bank_err;
  logic          [L2Banks-1:0]                         pf_lookup;
  logic          [L2Banks-1:0]                         pf_hit;
  logic          [L2Banks-1:0]                         pf_miss;
  logic          [L2Banks-1:0]                         pf_snoop;
  logic          [L2Banks-1:0]                         pf_binv;
  logic          [L2Banks-1:0]                         pf_vwb;
  logic          [L2Banks-1:0]                         pf_fix;
  logic          [     NC-1:0][L2ReqIdW-1:0]           ack_id;

  // One injection target per arm: bank 1 takes it only when bank 0 does not in that cycle.
  assign inj_data_arm[0]     = inj_i.data_arm;
  assign inj_data_arm[1]     = inj_i.data_arm && !inj_data_done[0];
  assign inj_tag_arm[0]      = inj_i.tag_arm;
  assign inj_tag_arm[1]      = inj_i.tag_arm && !inj_tag_done[0];
  assign inj_ack_o.data_done = inj_data_done != '0;
  assign inj_ack_o.tag_done  = inj_tag_done != '0;

  for (genvar c = 0; c < NC; c++) begin : g_ack
    assign ack_id[c]      = ack_i[c].id;
    assign ack_ready_o[c] = 1'b1;
  end

  for (genvar b = 0; b < L2Banks; b++) begin : g_bank
    logic     [NC:0] rq_valid;
    l2_breq_t [NC:0] rq;
    logic     [NC:0] rq_ready;

    for (genvar c = 0; c < NC; c++) begin : g_rq
      assign rq_valid[c]        = p_breq_valid[c][b];
      assign rq[c]              = p_breq[c];
      assign p_breq_ready[c][b] = rq_ready[c];
    end
    assign rq_valid[NC]    = ctl_rq_valid[b];
    assign rq[NC]          = ctl_rq;
    assign ctl_rq_ready[b] = rq_ready[NC];

    ib_l2_bank #(
        .Cfg   (Cfg),
        .Bank  (b),
        .ErrSrc(ErrSrcArray)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .init_busy_o      (init_busy[b]),
        .rq_valid_i       (rq_valid),
        .rq_i             (rq),
        .rq_ready_o       (rq_ready),
        .mshr_avail_i     (mshr_avail[b]),
        .mshr_alloc_o     (mshr_alloc[b]),
        .mshr_addr_o      (mshr_addr[b]),
        .mshr_idx_o       (mshr_idx[b]),
        .fill_valid_i     (fill_valid[b]),
        .fill_i           (fill[b]),
        .fill_ready_o     (fill_ready[b]),
        .wbb_avail_i      (wbb_avail[b]),
        .wbb_alloc_o      (wbb_alloc[b]),
        .wbb_line_o       (wbb_line[b]),
        .wbb_slot_i       (wbb_slot[b]),
        .wbb_dvalid_o     (wbb_dvalid[b]),
        .wbb_dslot_o      (wbb_dslot[b]),
        .wbb_dline_o      (wbb_dline[b]),
        .wbb_dbad_o       (wbb_dbad[b]),
        .wbb_valid_i      (wbb_valid),
        .wbb_lines_i      (wbb_lines),
        .sq_valid_o       (sq_valid[b]),
        .sq_o             (sq[b]),
        .sq_gnt_i         (sq_gnt[b]),
        .ans_valid_i      ({ans_valid[1][b], ans_valid[0][b]}),
        .ans_i            (ans),
        .ack_valid_i      (ack_valid_i),
        .ack_id_i         (ack_id),
        .ack_hit_o        (ack_hit[b]),
        .rb_valid_o       (rb_valid[b]),
        .rb_o             (rb[b]),
        .rb_ready_i       (rb_ready[b]),
        .tagrd_valid_i    (tagrd_valid[b]),
        .tagrd_set_i      (tagrd_set),
        .tagrd_ready_o    (tagrd_ready[b]),
        .tagrd_done_o     (tagrd_done[b]),
        .tagrd_vmask_o    (tagrd_vmask[b]),
        .tagrd_tag_o      (tagrd_tag[b]),
        .ctl_done_o       (ctl_done[b]),
        .inj_data_arm_i   (inj_data_arm[b]),
        .inj_tag_arm_i    (inj_tag_arm[b]),
        .inj_mask_i       (inj_i.flip_mask),
        .inj_data_done_o  (inj_data_done[b]),
        .inj_tag_done_o   (inj_tag_done[b]),
        .err_valid_o      (bank_err_valid[b]),
        .err_o            (bank_err[b]),
        .perf_lookup_o    (pf_lookup[b]),
        .perf_hit_o       (pf_hit[b]),
        .perf_miss_o      (pf_miss[b]),
        .perf_snoop_o     (pf_snoop[b]),
        .perf_back_inval_o(pf_binv[b]),
        .perf_victim_wb_o (pf_vwb[b]),
        .perf_ecc_fix_o   (pf_fix[b])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // MSHRs, write-back buffer, AXI master
  // ---------------------------------------------------------------------------------------------
  logic          [ M-1:0]       m_ar_req;
  logic          [ M-1:0][31:0] m_ar_addr;
  logic          [ M-1:0]       m_ar_gnt;
  logic          [ M-1:0]       m_quar;
  logic          [ M-1:0]       m_r_valid;
  logic          [  63:0]       r_data;
  logic                         r_err;
  logic                         r_last;
  logic          [ M-1:0]       m_exp;
  logic          [NC-1:0]       ns_rsp_valid;
  l2_beat_t      [NC-1:0]       ns_rsp;
  logic          [NC-1:0]       ns_rsp_ready;
  logic          [   3:0]       axi_err_valid;
  ib_err_event_t [   3:0]       axi_err;
  logic                         pf_ar;
  logic                         pf_aw;

  ib_l2_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .avail_o     (mshr_avail),
      .alloc_i     (mshr_alloc),
      .alloc_addr_i(mshr_addr),
      .alloc_idx_i (mshr_idx),
      .ar_req_o    (m_ar_req),
      .ar_addr_o   (m_ar_addr),
      .ar_gnt_i    (m_ar_gnt),
      .quar_i      (m_quar),
      .wbb_valid_i (wbb_valid),
      .wbb_line_i  (wbb_lines),
      .r_valid_i   (m_r_valid),
      .r_data_i    (r_data),
      .r_err_i     (r_err),
      .r_last_i    (r_last),
      .exp_i       (m_exp),
      .fill_valid_o(fill_valid),
      .fill_o      (fill),
      .fill_ready_i(fill_ready)
  );

  ib_l2_wbb #(
      .Cfg(Cfg)
  ) u_wbb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .avail_o     (wbb_avail),
      .alloc_i     (wbb_alloc),
      .alloc_line_i(wbb_line),
      .alloc_slot_o(wbb_slot),
      .dvalid_i    (wbb_dvalid),
      .dslot_i     (wbb_dslot),
      .dline_i     (wbb_dline),
      .dbad_i      (wbb_dbad),
      .valid_o     (wbb_valid),
      .line_o      (wbb_lines),
      .data_o      (wbb_data),
      .aw_req_o    (wbb_aw_req),
      .aw_gnt_i    (wbb_aw_gnt),
      .done_i      (wbb_done)
  );

  ib_l2_axi #(
      .Cfg      (Cfg),
      .ErrSrc   (ErrSrcAxi),
      .aw_chan_t(aw_chan_t),
      .w_chan_t (w_chan_t),
      .b_chan_t (b_chan_t),
      .ar_chan_t(ar_chan_t),
      .r_chan_t (r_chan_t)
  ) u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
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
      .mshr_req_i     (m_ar_req),
      .mshr_addr_i    (m_ar_addr),
      .mshr_gnt_o     (m_ar_gnt),
      .mshr_quar_o    (m_quar),
      .mshr_r_valid_o (m_r_valid),
      .r_data_o       (r_data),
      .r_err_o        (r_err),
      .r_last_o       (r_last),
      .mshr_exp_o     (m_exp),
      .wbb_req_i      (wbb_aw_req),
      .wbb_line_i     (wbb_lines),
      .wbb_data_i     (wbb_data),
      .wbb_gnt_o      (wbb_aw_gnt),
      .wbb_done_o     (wbb_done),
      .ns_valid_i     (ns_valid),
      .ns_i           (ns),
      .ns_ready_o     (ns_ready),
      .nsw_valid_i    (nsw_valid),
      .nsw_i          (nsw),
      .nsw_ready_o    (nsw_ready),
      .ns_rsp_valid_o (ns_rsp_valid),
      .ns_rsp_o       (ns_rsp),
      .ns_rsp_ready_i (ns_rsp_ready),
      .timeout_limit_i(timeout_limit_i),
      .force_i        (inj_i.axi_timeout),
      .err_valid_o    (axi_err_valid),
      .err_o          (axi_err),
      .perf_ar_o      (pf_ar),
      .perf_aw_o      (pf_aw)
  );

  // ---------------------------------------------------------------------------------------------
  // Snoop channels, response channels
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NC; c++) begin : g_core
    logic     [L2Banks-1:0] sqv;
    l2_snpq_t [L2Banks-1:0] sqd;
    logic     [L2Banks-1:0] sqg;

    for (genvar b = 0; b < L2Banks; b++) begin : g_b
      assign sqv[b]       = sq_valid[b][c];
      assign sqd[b]       = sq[b][c];
      assign sq_gnt[b][c] = sqg[b];
    end

    ib_l2_snoop #(
        .Cfg       (Cfg),
        .coh_snp_t (coh_snp_t),
        .coh_srsp_t(coh_srsp_t)
    ) u_snoop (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .sq_valid_i  (sqv),
        .sq_i        (sqd),
        .sq_gnt_o    (sqg),
        .snp_valid_o (snp_valid_o[c]),
        .snp_o       (snp_o[c]),
        .snp_ready_i (snp_ready_i[c]),
        .srsp_valid_i(srsp_valid_i[c]),
        .srsp_i      (srsp_i[c]),
        .srsp_ready_o(srsp_ready_o[c]),
        .ans_valid_o (ans_valid[c]),
        .ans_o       (ans[c])
    );

    // Response channel: round-robin over bank 0, bank 1 and the NoSnoop answers, held on one
    // source until its transaction's last beat; a registered output (the L1 is always ready).
    logic     [2:0] src_valid;
    l2_beat_t [2:0] src_beat;
    logic     [2:0] gnt;
    logic     [2:0] sel;
    logic           lock_q;
    logic     [2:0] lock_src_q;
    logic           take;
    l2_beat_t       beat;
    logic           rsp_valid_q;
    coh_rsp_t       rsp_q;

    assign src_valid = {ns_rsp_valid[c], rb_valid[1][c], rb_valid[0][c]};
    assign src_beat  = {ns_rsp[c], rb[1][c], rb[0][c]};

    ib_arb_rr #(
        .N(3)
    ) u_rsp_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (src_valid),
        .gnt_o    (gnt),
        .advance_i(take && !lock_q)
    );

    assign sel  = lock_q ? (lock_src_q & src_valid) : gnt;
    assign take = (sel != '0);

    always_comb begin
      beat = src_beat[0];
      for (int unsigned i = 0; i < 3; i++) begin
        if (sel[i]) beat = src_beat[i];
      end
    end

    assign rb_ready[0][c]  = sel[0];
    assign rb_ready[1][c]  = sel[1];
    assign ns_rsp_ready[c] = sel[2];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_q      <= 1'b0;
        lock_src_q  <= '0;
        rsp_valid_q <= 1'b0;
      end else begin
        rsp_valid_q <= take;
        if (take) begin
          lock_q     <= !beat.last;
          lock_src_q <= sel;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (take) begin
        rsp_q.kind  <= beat.kind;
        rsp_q.id    <= beat.id;
        rsp_q.data  <= beat.data[Dw-1:0];
        rsp_q.last  <= beat.last;
        rsp_q.resp  <= beat.resp;
        rsp_q.grant <= beat.grant;
      end
    end

    assign rsp_valid_o[c] = rsp_valid_q;
    assign rsp_o[c]       = rsp_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Control walker, errors, counters
  // ---------------------------------------------------------------------------------------------
  logic ctl_busy;
  logic ctl_ready;

  ib_l2_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_valid_i   (ctl_op_valid_i && (init_busy == '0)),
      .op_ready_o   (ctl_ready),
      .op_i         (ctl_op_i),
      .op_all_i     (ctl_op_all_i),
      .op_addr_i    (ctl_op_addr_i),
      .busy_o       (ctl_busy),
      .rq_valid_o   (ctl_rq_valid),
      .rq_o         (ctl_rq),
      .rq_ready_i   (ctl_rq_ready),
      .done_i       (ctl_done),
      .wb_take_i    (ctl_done & wbb_alloc),
      .wb_slot_i    (wbb_slot),
      .wbb_valid_i  (wbb_valid),
      .tagrd_valid_o(tagrd_valid),
      .tagrd_set_o  (tagrd_set),
      .tagrd_ready_i(tagrd_ready),
      .tagrd_done_i (tagrd_done),
      .tagrd_vmask_i(tagrd_vmask),
      .tagrd_tag_i  (tagrd_tag)
  );

  // Busy from reset until both tag arrays are cleared, and while an operation runs.
  assign ctl_busy_o     = ctl_busy || (init_busy != '0);
  assign ctl_op_ready_o = ctl_ready && (init_busy == '0);

  always_comb begin
    for (int unsigned b = 0; b < L2Banks; b++) begin
      err_valid_o[L2ErrTag0+b]  = bank_err_valid[b][0];
      err_o[L2ErrTag0+b]        = bank_err[b][0];
      err_valid_o[L2ErrData0+b] = bank_err_valid[b][1];
      err_o[L2ErrData0+b]       = bank_err[b][1];
    end
    err_valid_o[L2ErrAxiRd]     = axi_err_valid[0];
    err_o[L2ErrAxiRd]           = axi_err[0];
    err_valid_o[L2ErrAxiWr]     = axi_err_valid[1];
    err_o[L2ErrAxiWr]           = axi_err[1];
    err_valid_o[L2ErrRdTimeout] = axi_err_valid[2];
    err_o[L2ErrRdTimeout]       = axi_err[2];
    err_valid_o[L2ErrWrTimeout] = axi_err_valid[3];
    err_o[L2ErrWrTimeout]       = axi_err[3];
  end

  always_comb begin
    perf_o            = '0;
    perf_o.lookup     = pf_lookup;
    perf_o.hit        = pf_hit;
    perf_o.miss       = pf_miss;
    perf_o.snoop      = pf_snoop;
    perf_o.back_inval = pf_binv;
    perf_o.victim_wb  = pf_vwb;
    perf_o.ecc_fix    = pf_fix;
    perf_o.axi_rd     = pf_ar;
    perf_o.axi_wr     = pf_aw;
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < NC; c++) begin : g_chk
    a_rsp_always_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o[c] |-> rsp_ready_i[c])
    else $error("ib_l2: core %0d's L1 did not take a response beat (coherence rule 4)", c);
    a_ack_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ack_valid_i[c] |-> (ack_hit[0][c] || ack_hit[1][c]))
    else $error("ib_l2: acknowledge of core %0d for no fill awaiting one", c);
    a_ack_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(ack_hit[0][c] && ack_hit[1][c]))
    else $error("ib_l2: acknowledge of core %0d freed an entry in both banks", c);
    a_snp_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     snp_valid_o[c] && !snp_ready_i[c] |=> snp_valid_o[c] && $stable(
        snp_o[c]
    ))
    else $error("ib_l2: snoop to core %0d changed before it was taken", c);
    a_req_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {req_valid_i[c], wdat_valid_i[c], srsp_valid_i[c], ack_valid_i[c], snp_ready_i[c]}
    ))
    else $error("ib_l2: handshake of core %0d unknown", c);
  end
  a_op_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctl_op_valid_i && !ctl_op_ready_o |=> ctl_op_valid_i)
  else $error("ib_l2: maintenance operation withdrawn before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2
