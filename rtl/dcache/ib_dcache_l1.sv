// ib_dcache_l1: the D-side L1 with the coherent memory side (doc/coherence.rst): the D-cache
//   (ib_dcache), its MSHRs (Cfg.DcacheMshrs ib_dcache_mshr), write-back buffer (ib_dcache_wbuf:
//   dc_wb_lines(Cfg) lines, one ib_dcache_wbb each) and non-cacheable side (ib_dcache_ncpath:
//   the uncached and device path ib_dcache_uc, the sequenced port's exclusive routing). Its
//   memory side (ib_dcache_memport) and snoop port (ib_dcache_snoop) are the coherent L1
//   interface. Beside the write-back lines the buffer has an evict line (the Evict of a clean
//   line leaving the cache) and a snoop line (a dirty line a snoop takes, copied for the
//   answer and never written back).
// Function: connects the D-cache to its MSHRs, write-back buffer and non-cacheable side, and
//   those to the memory side, which puts their requests on the coherent channels, routes the
//   responses back and forms the memory-side error events.
// Latency: as ib_dcache, the buffers and ib_dcache_memport (no register of its own).
// Handshakes: LSU ports valid/gnt (read answers in order), device port valid/ready with a
//   one-cycle answer, coherent channels valid/ready (rsp_ready_o high).
`include "ib_coh_typedef.svh"

module ib_dcache_l1
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault,
    parameter type tcm_req_t = ib_pkg::ib_tcm_req_t,
    parameter type mem_rsp_t = ib_pkg::ib_mem_rsp_t,
    parameter type dev_req_t = ib_pkg::ib_dev_req_t,
    parameter type dev_rsp_t = ib_pkg::ib_dev_rsp_t,
    parameter type coh_req_t = `IB_COH_REQ_T(Cfg.AxiIdWidth),
    parameter type coh_wdat_t = `IB_COH_WDAT_T(Cfg.AxiDataWidth),
    parameter type coh_rsp_t = `IB_COH_RSP_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    parameter type coh_snp_t = `IB_COH_SNP_T(4),
    parameter type coh_srsp_t = `IB_COH_SRSP_T(4, Cfg.AxiDataWidth),
    parameter type coh_ack_t = `IB_COH_ACK_T(Cfg.AxiIdWidth),
    parameter type dc_row_addr_t = ib_dcache_pkg::dc_row_addr_t,  // the read's early set and row
    localparam int unsigned Mshrs = Cfg.DcacheMshrs,
    localparam int unsigned WbN = dc_wb_lines(Cfg),
    localparam int unsigned NB = dc_wb_slots(Cfg),  // write-back, evict, snoop line
    localparam int unsigned NbW = $clog2(NB),
    localparam int unsigned IndexW = dc_index_w(Cfg),
    localparam int unsigned AxiDw = Cfg.AxiDataWidth,
    localparam int unsigned AxiSw = AxiDw / 8,
    localparam int unsigned DcsRspW = $bits(dcs_rsp_t)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Cache control
    input  ib_cache_ctl_t        cache_ctl_i,
    input  ib_pma_t              pma_i,            // memory attribute regions (non-cacheable)
    input  logic          [ 7:0] excl_retry_i,     // retries of an exclusive AMO
    output logic                 excl_fail_o,      // an exclusive write was answered OKAY
    output logic                 dc_busy_o,
    output logic                 core_idle_o,      // no core request or answer outstanding
    output logic                 wr_idle_o,        // every drained store performed
    // Read port (loads and LR to AXI memory)
    input  logic                 rd_valid_i,
    input  logic                 rd_spec_i,        // the read without the EX advance
    input  dc_row_addr_t         rd_row_addr_i,    // its set index and row (early)
    input  tcm_req_t             rd_req_i,
    output logic                 rd_gnt_o,
    output logic                 rd_rsp_valid_o,
    output mem_rsp_t             rd_rsp_o,
    input  logic                 rd_deny_i,        // the read in lookup is PMP-denied
    input  logic                 rd_live_i,        // the next read answered has a live uop
    input  logic                 rd_oldest_i,      // ... which is the oldest (uncached read)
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
    output logic                 evict_set_o,      // only the set is known (tag parity error)
    // AXI device accesses from the device bridge
    input  logic                 dev_valid_i,
    input  dev_req_t             dev_req_i,
    output logic                 dev_ready_o,
    output logic                 dev_rsp_valid_o,
    output dev_rsp_t             dev_rsp_o,
    // Coherent request and request data (L1 to L2)
    output logic                 req_valid_o,
    output coh_req_t             req_o,
    input  logic                 req_ready_i,
    output logic                 wdat_valid_o,
    output coh_wdat_t            wdat_o,
    input  logic                 wdat_ready_i,
    // Coherent response (L2 to L1); rsp_timeout_i qualifies an error as a progress timeout
    input  logic                 rsp_valid_i,
    input  coh_rsp_t             rsp_i,
    output logic                 rsp_ready_o,
    input  logic                 rsp_timeout_i,
    // Snoop and snoop response
    input  logic                 snp_valid_i,
    input  coh_snp_t             snp_i,
    output logic                 snp_ready_o,
    output logic                 srsp_valid_o,
    output coh_srsp_t            srsp_o,
    input  logic                 srsp_ready_i,
    // Completion acknowledge (L1 to L2)
    output logic                 ack_valid_o,
    output coh_ack_t             ack_o,
    input  logic                 ack_ready_i,
    // Error events, one port per detector: D-cache (ESRC_DCACHE: lookup, write-back copy half 0
    // and 1) and memory side (ESRC_AXI_D: MSHR 0, MSHR 1, uncached path, write-back); widths
    // IbErrDcDets and IbErrAxiDDets (checked)
    output logic          [ 2:0] err_valid_o,
    output ib_err_event_t [ 2:0] err_o,
    output logic          [ 3:0] mem_err_valid_o,
    output ib_err_event_t [ 3:0] mem_err_o,
    // Performance event: a miss allocated an MSHR
    output logic                 perf_miss_o,
    // Error injection (fault collector): dc_arm flips flip_mask over the next data word written,
    // dc_tag_arm forces a parity error on the next tag written; one-cycle done pulses
    input  ib_inject_t           inj_i,
    output logic                 inj_done_o,
    output logic                 inj_tag_done_o
);

  localparam int unsigned NRd = Mshrs + 1;
  localparam int unsigned NWr = WbN + 1;

  if ($bits(dc_row_addr_t) != dc_row_addr_w(Cfg)) begin : g_chk_row_addr
    $error("ib_dcache_l1: dc_row_addr_t must be the row address of Cfg");
  end

  // ---------------------------------------------------------------------------------------------
  // Requesters of the memory side
  // ---------------------------------------------------------------------------------------------
  logic [NRd-1:0] rq_gnt;
  logic [NRd-1:0] rd_valid;
  logic [AxiDw-1:0] rd_data;
  logic rd_err;
  logic rd_last;
  logic [NWr-1:0] wq_gnt;
  logic [NWr-1:0] wd_gnt;
  logic [NWr-1:0] wr_valid;
  logic wr_err;
  logic [WbN-1:0] wb_aw_valid;
  logic [WbN-1:0][31:0] wb_aw_addr;
  logic [WbN-1:0] wb_w_valid;
  logic [WbN-1:0][AxiDw-1:0] wb_w_data;
  logic [WbN-1:0] wb_w_last;
  logic ev_valid;  // the evict line's Evict
  logic [31:0] ev_addr;
  logic uc_ar_valid;
  logic [31:0] uc_ar_addr;
  logic [2:0] uc_ar_size;
  logic [3:0] uc_ar_cache;
  logic uc_ar_user;
  logic uc_aw_valid;
  logic [31:0] uc_aw_addr;
  logic [2:0] uc_aw_size;
  logic [3:0] uc_aw_cache;
  logic uc_aw_user;
  logic uc_w_valid;
  logic [AxiDw-1:0] uc_w_data;
  logic [AxiSw-1:0] uc_w_strb;
  logic [Mshrs-1:0] ms_ar_valid;
  logic [Mshrs-1:0][31:0] ms_ar_addr;
  logic [Mshrs-1:0] ms_ar_user;
  ib_coh_pkg::coh_req_op_e [Mshrs-1:0] ms_ar_op;
  logic [Mshrs-1:0] ms_beat_err;
  logic uc_err;
  logic uc_err_posted;
  logic [31:0] uc_err_addr;
  logic [WbN-1:0] wb_b_err;

  // Between the D-cache's lookup stages and engine and its MSHRs, write-back buffer and
  // uncached path
  logic [Mshrs-1:0] ms_alloc;
  logic [DcLineW-1:0] ms_alloc_line;
  logic [1:0] ms_alloc_way;
  logic [2:0] ms_alloc_word;
  logic ms_alloc_user;
  ib_coh_pkg::coh_req_op_e ms_alloc_op;
  logic [Mshrs-1:0] ms_store;
  logic [DcRowW-1:0] ms_store_row;
  logic [7:0] ms_store_be;
  logic [63:0] ms_store_data;
  logic [2:0] ms_fb_word;
  logic [DcRowW-1:0] fill_row;
  logic [Mshrs-1:0] fill_done;
  logic wb_load;
  logic [DcLineW-1:0] wb_load_line;
  logic [IndexW-1:0] wb_load_index;
  logic [1:0] wb_load_way;
  logic wb_row_valid;
  logic [DcRowW-1:0] wb_row;
  logic [1:0][DcCodeW-1:0] wb_row_code;
  logic uc_rd;
  logic uc_wr;
  logic [31:0] uc_addr;
  logic [7:0] uc_be;
  logic [63:0] uc_data;
  logic uc_user;
  logic [Mshrs-1:0] ms_active;
  logic [Mshrs-1:0][DcLineW-1:0] ms_line;
  logic [Mshrs-1:0][1:0] ms_way;
  logic [Mshrs-1:0] ms_fb_valid;
  logic [Mshrs-1:0][31:0] ms_fb_data;
  logic [Mshrs-1:0] ms_fb_err;
  logic [Mshrs-1:0] ms_fill_req;
  logic [Mshrs-1:0] ms_fill_err;
  logic [Mshrs-1:0][63:0] ms_fill_data;
  logic [Mshrs-1:0] ms_has_store;
  logic [Mshrs-1:0] ms_upg;
  logic [Mshrs-1:0] ms_merge_ok;
  logic [Mshrs-1:0] ms_fb_line;
  logic [Mshrs-1:0] ms_snp_take;
  logic [Mshrs-1:0] ms_fill_upg;
  logic [Mshrs-1:0] ms_fill_shared;
  logic [Mshrs-1:0] ms_fill_lost;
  logic [Mshrs-1:0] ms_st_wait;
  logic wb_copy;
  logic [IndexW-1:0] wb_copy_index;
  logic [1:0] wb_copy_way;
  logic [DcLineW-1:0] wb_copy_line;
  logic [NB-1:0] wb_busy;
  logic wb_full;
  logic [NB-1:0][DcLineW-1:0] wb_line;
  logic [1:0] wb_ecc_single;
  logic [1:0] wb_ecc_double;
  logic [1:0][6:0] wb_syndrome;
  logic [NB-1:0][IndexW-1:0] wbe_copy_index;
  logic [NB-1:0][1:0] wbe_copy_way;
  logic uc_idle;
  logic uc_wr_owed;
  logic uc_rd_done;
  logic [31:0] uc_rd_data;
  logic uc_rd_err;
  logic uc_ar_lock;
  logic uc_aw_lock;
  logic uc_xerr;
  logic [1:0] uc_xerr_synd;
  logic rd_exok;
  logic wr_exok;
  // The cache's sequenced port behind the non-cacheable side's routing
  logic c_dcs_valid;
  logic [DcsRspW-1:0] c_dcs_rsp;  // dcs_rsp_t of the cache
  logic uc_busy;  // device or exclusive access: no uncached access of the cache
  logic c_dcs_gnt;
  logic c_dcs_done;
  // Snoop port, snoop line
  logic wb_load_snp;
  logic sl_free;
  logic wb_load_ev;
  logic el_free;
  logic ev_gnt;
  logic ev_done;
  logic rd_mod;
  logic rd_shared;
  logic rd_comp;
  logic snp_lk_req;
  logic [DcLineW-1:0] snp_lk_line;
  logic snp_lk_keep;
  logic snp_lk_gnt;
  logic snp_res_valid;
  dc_snp_res_e snp_res;
  logic [NbW-1:0] snp_buf;
  logic [NB-1:0] wbe_copied;
  logic [$clog2((DcLineBytes*8)/AxiDw)-1:0] snp_beat;
  logic [NB-1:0][AxiDw-1:0] wbe_snp_data;
  logic [NB-1:0] wbe_owned;
  logic [NB-1:0] snp_give_up;
  logic sl_release;
  logic snp_answering;

  // ---------------------------------------------------------------------------------------------
  // D-cache: lookup stages, engine, arrays
  // ---------------------------------------------------------------------------------------------
  ib_dcache #(
      .Cfg      (Cfg),
      .tcm_req_t(tcm_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_dcache (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cache_ctl_i     (cache_ctl_i),
      .dc_busy_o       (dc_busy_o),
      .core_idle_o     (core_idle_o),
      .wr_idle_o       (wr_idle_o),
      .rd_valid_i      (rd_valid_i),
      .rd_spec_i       (rd_spec_i),
      .rd_row_addr_i   (rd_row_addr_i),
      .rd_req_i        (rd_req_i),
      .rd_gnt_o        (rd_gnt_o),
      .rd_rsp_valid_o  (rd_rsp_valid_o),
      .rd_rsp_o        (rd_rsp_o),
      .rd_deny_i       (rd_deny_i),
      .rd_live_i       (rd_live_i),
      .rd_oldest_i     (rd_oldest_i),
      .st_valid_i      (st_valid_i),
      .st_req_i        (st_req_i),
      .st_gnt_o        (st_gnt_o),
      .dcs_valid_i     (c_dcs_valid),
      .dcs_req_i       (dcs_req_i),
      .dcs_gnt_o       (c_dcs_gnt),
      .dcs_done_o      (c_dcs_done),
      .dcs_rsp_o       (c_dcs_rsp),
      .evict_valid_o   (evict_valid_o),
      .evict_addr_o    (evict_addr_o),
      .evict_set_o     (evict_set_o),
      .dev_valid_i     (uc_busy),
      .pma_i           (pma_i),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .perf_miss_o     (perf_miss_o),
      .inj_i           (inj_i),
      .inj_done_o      (inj_done_o),
      .inj_tag_done_o  (inj_tag_done_o),
      .ms_alloc_o      (ms_alloc),
      .ms_alloc_line_o (ms_alloc_line),
      .ms_alloc_way_o  (ms_alloc_way),
      .ms_alloc_word_o (ms_alloc_word),
      .ms_alloc_user_o (ms_alloc_user),
      .ms_alloc_op_o   (ms_alloc_op),
      .ms_store_o      (ms_store),
      .ms_store_row_o  (ms_store_row),
      .ms_store_be_o   (ms_store_be),
      .ms_store_data_o (ms_store_data),
      .ms_fb_word_o    (ms_fb_word),
      .fill_row_o      (fill_row),
      .fill_done_o     (fill_done),
      .wb_load_o       (wb_load),
      .wb_load_line_o  (wb_load_line),
      .wb_load_index_o (wb_load_index),
      .wb_load_way_o   (wb_load_way),
      .wb_load_snp_o   (wb_load_snp),
      .wb_load_ev_o    (wb_load_ev),
      .wb_row_valid_o  (wb_row_valid),
      .wb_row_o        (wb_row),
      .wb_row_code_o   (wb_row_code),
      .uc_rd_o         (uc_rd),
      .uc_wr_o         (uc_wr),
      .uc_addr_o       (uc_addr),
      .uc_be_o         (uc_be),
      .uc_data_o       (uc_data),
      .uc_user_o       (uc_user),
      .ms_active_i     (ms_active),
      .ms_line_i       (ms_line),
      .ms_way_i        (ms_way),
      .ms_fb_valid_i   (ms_fb_valid),
      .ms_fb_data_i    (ms_fb_data),
      .ms_fb_err_i     (ms_fb_err),
      .ms_fill_req_i   (ms_fill_req),
      .ms_fill_err_i   (ms_fill_err),
      .ms_fill_data_i  (ms_fill_data),
      .ms_has_store_i  (ms_has_store),
      .ms_upg_i        (ms_upg),
      .ms_merge_ok_i   (ms_merge_ok),
      .ms_fb_line_i    (ms_fb_line),
      .ms_snp_take_o   (ms_snp_take),
      .ms_fill_upg_i   (ms_fill_upg),
      .ms_fill_shared_i(ms_fill_shared),
      .ms_fill_lost_i  (ms_fill_lost),
      .ms_st_wait_o    (ms_st_wait),
      .wb_copy_i       (wb_copy),
      .wb_copy_index_i (wb_copy_index),
      .wb_copy_way_i   (wb_copy_way),
      .wb_copy_line_i  (wb_copy_line),
      .wb_busy_i       (wb_busy),
      .wb_full_i       (wb_full),
      .sl_free_i       (sl_free),
      .el_free_i       (el_free),
      .wb_line_i       (wb_line),
      .wb_index_i      (wbe_copy_index),
      .wb_way_i        (wbe_copy_way),
      .wb_ecc_single_i (wb_ecc_single),
      .wb_ecc_double_i (wb_ecc_double),
      .wb_syndrome_i   (wb_syndrome),
      .snp_req_i       (snp_lk_req),
      .snp_line_i      (snp_lk_line),
      .snp_keep_i      (snp_lk_keep),
      .snp_gnt_o       (snp_lk_gnt),
      .snp_res_valid_o (snp_res_valid),
      .snp_res_o       (snp_res),
      .snp_buf_o       (snp_buf),
      .uc_idle_i       (uc_idle),
      .uc_wr_owed_i    (uc_wr_owed),
      .uc_rd_done_i    (uc_rd_done),
      .uc_rd_data_i    (uc_rd_data),
      .uc_rd_err_i     (uc_rd_err)
  );

  // ---------------------------------------------------------------------------------------------
  // MSHRs, write-back buffer, uncached and device path
  // ---------------------------------------------------------------------------------------------
  for (genvar i = 0; i < Mshrs; i++) begin : g_mshr
    ib_dcache_mshr #(
        .Cfg(Cfg)
    ) u_mshr (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .alloc_i      (ms_alloc[i]),
        .alloc_line_i (ms_alloc_line),
        .alloc_way_i  (ms_alloc_way),
        .alloc_word_i (ms_alloc_word),
        .alloc_user_i (ms_alloc_user),
        .alloc_op_i   (ms_alloc_op),
        .snp_take_i   (ms_snp_take[i]),
        .store_i      (ms_store[i]),
        .store_row_i  (ms_store_row),
        .store_be_i   (ms_store_be),
        .store_data_i (ms_store_data),
        .ar_valid_o   (ms_ar_valid[i]),
        .ar_addr_o    (ms_ar_addr[i]),
        .ar_user_o    (ms_ar_user[i]),
        .ar_op_o      (ms_ar_op[i]),
        .ar_gnt_i     (rq_gnt[i]),
        .r_valid_i    (rd_valid[i]),
        .r_data_i     (rd_data),
        .r_err_i      (rd_err),
        .r_last_i     (rd_last),
        .r_comp_i     (rd_comp),
        .r_mod_i      (rd_mod),
        .r_shared_i   (rd_shared),
        .fb_word_i    (ms_fb_word),
        .fb_valid_o   (ms_fb_valid[i]),
        .fb_data_o    (ms_fb_data[i]),
        .fb_err_o     (ms_fb_err[i]),
        .fill_req_o   (ms_fill_req[i]),
        .fill_err_o   (ms_fill_err[i]),
        .fill_upg_o   (ms_fill_upg[i]),
        .fill_shared_o(ms_fill_shared[i]),
        .fill_lost_o  (ms_fill_lost[i]),
        .fill_row_i   (fill_row),
        .fill_data_o  (ms_fill_data[i]),
        .fill_done_i  (fill_done[i]),
        .active_o     (ms_active[i]),
        .line_o       (ms_line[i]),
        .way_o        (ms_way[i]),
        .has_store_o  (ms_has_store[i]),
        .upg_o        (ms_upg[i]),
        .merge_ok_o   (ms_merge_ok[i]),
        .fb_line_o    (ms_fb_line[i]),
        .beat_err_o   (ms_beat_err[i])
    );
  end

  // Write-back buffer: write-back lines, evict line, snoop line (ib_dcache_wbuf).
  ib_dcache_wbuf #(
      .Cfg(Cfg)
  ) u_wbuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (wb_load),
      .load_line_i  (wb_load_line),
      .load_index_i (wb_load_index),
      .load_way_i   (wb_load_way),
      .load_snp_i   (wb_load_snp),
      .load_ev_i    (wb_load_ev),
      .busy_o       (wb_busy),
      .full_o       (wb_full),
      .sl_free_o    (sl_free),
      .el_free_o    (el_free),
      .line_o       (wb_line),
      .index_o      (wbe_copy_index),
      .way_o        (wbe_copy_way),
      .copy_o       (wb_copy),
      .copy_index_o (wb_copy_index),
      .copy_way_o   (wb_copy_way),
      .copy_line_o  (wb_copy_line),
      .ecc_single_o (wb_ecc_single),
      .ecc_double_o (wb_ecc_double),
      .syndrome_o   (wb_syndrome),
      .row_valid_i  (wb_row_valid),
      .row_i        (wb_row),
      .row_code_i   (wb_row_code),
      .wb_aw_valid_o(wb_aw_valid),
      .wb_aw_addr_o (wb_aw_addr),
      .wb_aw_gnt_i  (wq_gnt[WbN-1:0]),
      .wb_w_valid_o (wb_w_valid),
      .wb_w_data_o  (wb_w_data),
      .wb_w_last_o  (wb_w_last),
      .wb_w_gnt_i   (wd_gnt[WbN-1:0]),
      .wb_b_valid_i (wr_valid[WbN-1:0]),
      .wb_b_err_i   (wr_err),
      .wb_b_err_o   (wb_b_err),
      .ev_valid_o   (ev_valid),
      .ev_addr_o    (ev_addr),
      .ev_gnt_i     (ev_gnt),
      .ev_done_i    (ev_done),
      .snp_beat_i   (snp_beat),
      .snp_data_o   (wbe_snp_data),
      .copied_o     (wbe_copied),
      .owned_o      (wbe_owned),
      .give_up_i    (snp_give_up),
      .release_i    (sl_release)
  );

  // ---------------------------------------------------------------------------------------------
  // Non-cacheable side: routing of the sequenced port (exclusive SC and AMO), LR flags of the
  // reads in flight, uncached and device path (ib_dcache_ncpath)
  // ---------------------------------------------------------------------------------------------
  ib_dcache_ncpath #(
      .Cfg      (Cfg),
      .dev_req_t(dev_req_t),
      .dev_rsp_t(dev_rsp_t)
  ) u_ncpath (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dc_en_i        (cache_ctl_i.dc_en),
      .pma_i          (pma_i),
      .excl_retry_i   (excl_retry_i),
      .excl_fail_o    (excl_fail_o),
      .dcs_valid_i    (dcs_valid_i),
      .dcs_req_i      (dcs_req_i),
      .dcs_gnt_o      (dcs_gnt_o),
      .dcs_done_o     (dcs_done_o),
      .dcs_rsp_o      (dcs_rsp_o),
      .c_dcs_valid_o  (c_dcs_valid),
      .c_dcs_gnt_i    (c_dcs_gnt),
      .c_dcs_done_i   (c_dcs_done),
      .c_dcs_rsp_i    (c_dcs_rsp),
      .wr_idle_i      (wr_idle_o),
      .rd_push_i      (rd_valid_i && rd_gnt_o),
      .rd_lock_i      (rd_req_i.lock),
      .rd_answer_i    (rd_rsp_valid_o),
      .uc_rd_i        (uc_rd),
      .uc_wr_i        (uc_wr),
      .uc_addr_i      (uc_addr),
      .uc_be_i        (uc_be),
      .uc_data_i      (uc_data),
      .uc_user_i      (uc_user),
      .uc_idle_o      (uc_idle),
      .uc_wr_owed_o   (uc_wr_owed),
      .uc_rd_done_o   (uc_rd_done),
      .uc_rd_data_o   (uc_rd_data),
      .uc_rd_err_o    (uc_rd_err),
      .dev_valid_i    (dev_valid_i),
      .dev_req_i      (dev_req_i),
      .dev_ready_o    (dev_ready_o),
      .dev_rsp_valid_o(dev_rsp_valid_o),
      .dev_rsp_o      (dev_rsp_o),
      .busy_o         (uc_busy),
      .ar_valid_o     (uc_ar_valid),
      .ar_addr_o      (uc_ar_addr),
      .ar_size_o      (uc_ar_size),
      .ar_cache_o     (uc_ar_cache),
      .ar_user_o      (uc_ar_user),
      .ar_lock_o      (uc_ar_lock),
      .ar_gnt_i       (rq_gnt[Mshrs]),
      .r_valid_i      (rd_valid[Mshrs]),
      .r_data_i       (rd_data),
      .r_err_i        (rd_err),
      .r_exok_i       (rd_exok),
      .aw_valid_o     (uc_aw_valid),
      .aw_addr_o      (uc_aw_addr),
      .aw_size_o      (uc_aw_size),
      .aw_cache_o     (uc_aw_cache),
      .aw_user_o      (uc_aw_user),
      .aw_lock_o      (uc_aw_lock),
      .aw_gnt_i       (wq_gnt[WbN]),
      .w_valid_o      (uc_w_valid),
      .w_data_o       (uc_w_data),
      .w_strb_o       (uc_w_strb),
      .w_gnt_i        (wd_gnt[WbN]),
      .b_valid_i      (wr_valid[WbN]),
      .b_err_i        (wr_err),
      .b_exok_i       (wr_exok),
      .err_o          (uc_err),
      .err_posted_o   (uc_err_posted),
      .err_addr_o     (uc_err_addr),
      .xerr_o         (uc_xerr),
      .xerr_synd_o    (uc_xerr_synd)
  );

  // ---------------------------------------------------------------------------------------------
  // Coherent memory side
  // ---------------------------------------------------------------------------------------------
  ib_dcache_memport #(
      .Cfg       (Cfg),
      .coh_req_t (coh_req_t),
      .coh_wdat_t(coh_wdat_t),
      .coh_rsp_t (coh_rsp_t),
      .coh_ack_t (coh_ack_t)
  ) u_memport (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ms_ar_valid_i  (ms_ar_valid),
      .ms_ar_addr_i   (ms_ar_addr),
      .ms_ar_user_i   (ms_ar_user),
      .ms_ar_op_i     (ms_ar_op),
      .fill_done_i    (fill_done),
      .ms_beat_err_i  (ms_beat_err),
      .ms_has_store_i (ms_has_store),
      .ms_st_wait_i   (ms_st_wait),
      .ms_line_i      (ms_line),
      .wb_aw_valid_i  (wb_aw_valid),
      .wb_aw_addr_i   (wb_aw_addr),
      .wb_w_valid_i   (wb_w_valid),
      .wb_w_data_i    (wb_w_data),
      .wb_w_last_i    (wb_w_last),
      .wb_b_err_i     (wb_b_err),
      .wb_line_i      (wb_line[WbN-1:0]),
      .ev_valid_i     (ev_valid && !snp_answering),
      .ev_addr_i      (ev_addr),
      .ev_gnt_o       (ev_gnt),
      .ev_done_o      (ev_done),
      .uc_ar_valid_i  (uc_ar_valid),
      .uc_ar_addr_i   (uc_ar_addr),
      .uc_ar_size_i   (uc_ar_size),
      .uc_ar_cache_i  (uc_ar_cache),
      .uc_ar_user_i   (uc_ar_user),
      .uc_ar_lock_i   (uc_ar_lock),
      .uc_aw_valid_i  (uc_aw_valid),
      .uc_aw_addr_i   (uc_aw_addr),
      .uc_aw_size_i   (uc_aw_size),
      .uc_aw_cache_i  (uc_aw_cache),
      .uc_aw_user_i   (uc_aw_user),
      .uc_aw_lock_i   (uc_aw_lock),
      .uc_w_valid_i   (uc_w_valid),
      .uc_w_data_i    (uc_w_data),
      .uc_w_strb_i    (uc_w_strb),
      .uc_err_i       (uc_err),
      .uc_err_posted_i(uc_err_posted),
      .uc_xerr_i      (uc_xerr),
      .uc_xerr_synd_i (uc_xerr_synd),
      .uc_err_addr_i  (uc_err_addr),
      .rq_gnt_o       (rq_gnt),
      .wq_gnt_o       (wq_gnt),
      .wd_gnt_o       (wd_gnt),
      .rd_valid_o     (rd_valid),
      .rd_data_o      (rd_data),
      .rd_err_o       (rd_err),
      .rd_exok_o      (rd_exok),
      .rd_last_o      (rd_last),
      .rd_mod_o       (rd_mod),
      .rd_shared_o    (rd_shared),
      .rd_comp_o      (rd_comp),
      .wr_valid_o     (wr_valid),
      .wr_err_o       (wr_err),
      .wr_exok_o      (wr_exok),
      .req_valid_o    (req_valid_o),
      .req_o          (req_o),
      .req_ready_i    (req_ready_i),
      .wdat_valid_o   (wdat_valid_o),
      .wdat_o         (wdat_o),
      .wdat_ready_i   (wdat_ready_i),
      .rsp_valid_i    (rsp_valid_i),
      .rsp_i          (rsp_i),
      .rsp_ready_o    (rsp_ready_o),
      .rsp_timeout_i  (rsp_timeout_i),
      .ack_valid_o    (ack_valid_o),
      .ack_o          (ack_o),
      .ack_ready_i    (ack_ready_i),
      .mem_err_valid_o(mem_err_valid_o),
      .mem_err_o      (mem_err_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Snoop port
  // ---------------------------------------------------------------------------------------------
  ib_dcache_snoop #(
      .Cfg       (Cfg),
      .coh_snp_t (coh_snp_t),
      .coh_srsp_t(coh_srsp_t)
  ) u_snoop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .snp_valid_i (snp_valid_i),
      .snp_i       (snp_i),
      .snp_ready_o (snp_ready_o),
      .srsp_valid_o(srsp_valid_o),
      .srsp_o      (srsp_o),
      .srsp_ready_i(srsp_ready_i),
      .lk_req_o    (snp_lk_req),
      .lk_line_o   (snp_lk_line),
      .lk_keep_o   (snp_lk_keep),
      .lk_gnt_i    (snp_lk_gnt),
      .res_valid_i (snp_res_valid),
      .res_i       (snp_res),
      .res_buf_i   (snp_buf),
      .buf_copied_i(wbe_copied),
      .beat_o      (snp_beat),
      .buf_data_i  (wbe_snp_data),
      .buf_owned_i (wbe_owned),
      .give_up_o   (snp_give_up),
      .release_o   (sl_release),
      .answering_o (snp_answering)
  );

endmodule : ib_dcache_l1
