// ib_dside: data side of the core complex: the D-cache (ib_dcache: lookup stages, engine,
//   arrays), its MSHRs (Cfg.DcacheMshrs ib_dcache_mshr), write-back buffer (dc_wb_lines(Cfg)
//   lines, one ib_dcache_wbb each), uncached and device path (ib_dcache_uc) and the AXI4 data
//   master (ib_axi_dmaster).
// Function: connects the bus requesters to the master (reads: MSHR 0 .. Mshrs-1, then the
//   uncached path; writes: the write-back lines, then the uncached path), routes R and B back
//   by requester, loads a dirty line into the lowest idle write-back line, and forms the data
//   master's error events (one port per requester; the write-back lines share one).
//   Non-cacheable AXI memory (cache disabled, or a memory attribute region): SCs and AMOs of the
//   sequenced port go to the uncached path as exclusive accesses instead of the cache, and an
//   uncached read of an LR is exclusive (a queue of the granted reads' LR flags, in answer order).
// Latency: as ib_dcache, the buffers and ib_axi_dmaster; its own registers hold a second
//   write-back event of a cycle for the next cycle and the LR flags of the reads in flight.
// Handshakes: LSU ports valid/gnt (read answers in order), device port valid/ready with a
//   one-cycle answer, AXI4 valid/ready.
`include "ib_axi_typedef.svh"

module ib_dside
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         tcm_req_t = ib_pkg::ib_tcm_req_t,
    parameter  type         mem_rsp_t = ib_pkg::ib_mem_rsp_t,
    parameter  type         dev_req_t = ib_pkg::ib_dev_req_t,
    parameter  type         dev_rsp_t = ib_pkg::ib_dev_rsp_t,
    parameter  type         aw_chan_t = `IB_AXI_AX_T(Cfg.AxiIdWidth),
    parameter  type         w_chan_t  = `IB_AXI_W_T(Cfg.AxiDataWidth),
    parameter  type         b_chan_t  = `IB_AXI_B_T(Cfg.AxiIdWidth),
    parameter  type         ar_chan_t = `IB_AXI_AX_T(Cfg.AxiIdWidth),
    parameter  type         r_chan_t  = `IB_AXI_R_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    localparam int unsigned Mshrs     = Cfg.DcacheMshrs,
    localparam int unsigned WbN       = dc_wb_lines(Cfg),
    localparam int unsigned IndexW    = dc_index_w(Cfg),
    localparam int unsigned AxiDw     = Cfg.AxiDataWidth,
    localparam int unsigned AxiSw     = AxiDw / 8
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
    output logic                 wr_idle_o,        // no posted store awaits its B (registered)
    // Read port (loads and LR to AXI memory)
    input  logic                 rd_valid_i,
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
    input  logic                 timeout_force_i,  // injection: the next transaction expires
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

  localparam int unsigned Beats = (DcLineBytes * 8) / AxiDw;
  localparam logic [2:0] FullSize = 3'($clog2(AxiSw));
  localparam int unsigned NRd = Mshrs + 1;
  localparam int unsigned NWr = WbN + 1;
  localparam int unsigned DcsRspW = $bits(dcs_rsp_t);

  // ---------------------------------------------------------------------------------------------
  // Requesters of the data master
  // ---------------------------------------------------------------------------------------------
  logic [    NRd-1:0]                   rq_valid;
  logic [    NRd-1:0][       31:0]      rq_addr;
  logic [    NRd-1:0][        7:0]      rq_len;
  logic [    NRd-1:0][        2:0]      rq_size;
  logic [    NRd-1:0][        1:0]      rq_burst;
  logic [    NRd-1:0][        3:0]      rq_cache;
  logic [    NRd-1:0]                   rq_user;
  logic [    NRd-1:0]                   rq_gnt;
  logic [    NRd-1:0]                   rd_valid;
  logic [  AxiDw-1:0]                   rd_data;
  logic                                 rd_err;
  logic                                 rd_last;
  logic [    NRd-1:0]                   rd_exp;
  logic [    NWr-1:0]                   wq_valid;
  logic [    NWr-1:0][       31:0]      wq_addr;
  logic [    NWr-1:0][        7:0]      wq_len;
  logic [    NWr-1:0][        2:0]      wq_size;
  logic [    NWr-1:0][        3:0]      wq_cache;
  logic [    NWr-1:0]                   wq_user;
  logic [    NWr-1:0]                   wq_gnt;
  logic [    NWr-1:0]                   wd_valid;
  logic [    NWr-1:0][  AxiDw-1:0]      wd_data;
  logic [    NWr-1:0][  AxiSw-1:0]      wd_strb;
  logic [    NWr-1:0]                   wd_last;
  logic [    NWr-1:0]                   wd_gnt;
  logic [    NWr-1:0]                   wr_valid;
  logic                                 wr_err;
  logic [    NWr-1:0]                   wr_exp;
  logic                                 timeout;
  logic [    WbN-1:0]                   wb_aw_valid;
  logic [    WbN-1:0][       31:0]      wb_aw_addr;
  logic [    WbN-1:0]                   wb_w_valid;
  logic [    WbN-1:0][  AxiDw-1:0]      wb_w_data;
  logic [    WbN-1:0]                   wb_w_last;
  logic                                 uc_ar_valid;
  logic [       31:0]                   uc_ar_addr;
  logic [        2:0]                   uc_ar_size;
  logic [        3:0]                   uc_ar_cache;
  logic                                 uc_ar_user;
  logic                                 uc_aw_valid;
  logic [       31:0]                   uc_aw_addr;
  logic [        2:0]                   uc_aw_size;
  logic [        3:0]                   uc_aw_cache;
  logic                                 uc_aw_user;
  logic                                 uc_w_valid;
  logic [  AxiDw-1:0]                   uc_w_data;
  logic [  AxiSw-1:0]                   uc_w_strb;
  logic [  Mshrs-1:0]                   ms_ar_valid;
  logic [  Mshrs-1:0][       31:0]      ms_ar_addr;
  logic [  Mshrs-1:0]                   ms_ar_user;
  logic [  Mshrs-1:0]                   ms_beat_err;
  logic                                 uc_err;
  logic                                 uc_err_posted;
  logic [       31:0]                   uc_err_addr;
  logic [    WbN-1:0]                   wb_b_err;

  // Between the D-cache's lookup stages and engine and its MSHRs, write-back buffer and
  // uncached path
  logic [  Mshrs-1:0]                   ms_alloc;
  logic [DcLineW-1:0]                   ms_alloc_line;
  logic [        1:0]                   ms_alloc_way;
  logic [        2:0]                   ms_alloc_word;
  logic                                 ms_alloc_user;
  logic [  Mshrs-1:0]                   ms_store;
  logic [ DcRowW-1:0]                   ms_store_row;
  logic [        7:0]                   ms_store_be;
  logic [       63:0]                   ms_store_data;
  logic [        2:0]                   ms_fb_word;
  logic [ DcRowW-1:0]                   fill_row;
  logic [  Mshrs-1:0]                   fill_done;
  logic                                 wb_load;
  logic [DcLineW-1:0]                   wb_load_line;
  logic [ IndexW-1:0]                   wb_load_index;
  logic [        1:0]                   wb_load_way;
  logic                                 wb_row_valid;
  logic [ DcRowW-1:0]                   wb_row;
  logic [        1:0][DcCodeW-1:0]      wb_row_code;
  logic                                 uc_rd;
  logic                                 uc_wr;
  logic [       31:0]                   uc_addr;
  logic [        7:0]                   uc_be;
  logic [       63:0]                   uc_data;
  logic                                 uc_user;
  logic [  Mshrs-1:0]                   ms_active;
  logic [  Mshrs-1:0][DcLineW-1:0]      ms_line;
  logic [  Mshrs-1:0][        1:0]      ms_way;
  logic [  Mshrs-1:0]                   ms_fb_valid;
  logic [  Mshrs-1:0][       31:0]      ms_fb_data;
  logic [  Mshrs-1:0]                   ms_fb_err;
  logic [  Mshrs-1:0]                   ms_fill_req;
  logic [  Mshrs-1:0]                   ms_fill_err;
  logic [  Mshrs-1:0][       63:0]      ms_fill_data;
  logic [  Mshrs-1:0]                   ms_has_store;
  logic                                 wb_copy;
  logic [ IndexW-1:0]                   wb_copy_index;
  logic [        1:0]                   wb_copy_way;
  logic [DcLineW-1:0]                   wb_copy_line;
  logic [    WbN-1:0]                   wb_busy;
  logic                                 wb_full;
  logic [    WbN-1:0][DcLineW-1:0]      wb_line;
  logic [        1:0]                   wb_ecc_single;
  logic [        1:0]                   wb_ecc_double;
  logic [        1:0][        6:0]      wb_syndrome;
  logic [    WbN-1:0]                   wbe_load;
  logic [    WbN-1:0]                   wbe_copy;
  logic [    WbN-1:0][ IndexW-1:0]      wbe_copy_index;
  logic [    WbN-1:0][        1:0]      wbe_copy_way;
  logic [    WbN-1:0][        1:0]      wbe_ecc_single;
  logic [    WbN-1:0][        1:0]      wbe_ecc_double;
  logic [    WbN-1:0][        1:0][6:0] wbe_syndrome;
  logic                                 uc_idle;
  logic                                 uc_wr_owed;
  logic                                 uc_rd_done;
  logic [       31:0]                   uc_rd_data;
  logic                                 uc_rd_err;
  logic                                 uc_rd_excl;
  logic                                 uc_ar_lock;
  logic                                 uc_aw_lock;
  logic                                 uc_xerr;
  logic [        1:0]                   uc_xerr_synd;
  logic                                 rd_exok;
  logic                                 wr_exok;
  logic [    NRd-1:0]                   rq_lock;
  logic [    NWr-1:0]                   wq_lock;
  // Exclusive SC and AMO of the sequenced port, LR flags of the reads in flight
  logic                                 dcs_nc;
  logic                                 dcs_nc_addr;
  logic                                 ex_valid;
  logic                                 ex_gnt;
  logic                                 ex_done;
  logic                                 c_dcs_gnt;
  logic                                 c_dcs_done;
  logic [DcsRspW-1:0]                   c_dcs_rsp;  // dcs_rsp_t of the cache
  logic [       31:0]                   ex_rdata;
  logic                                 ex_err;
  logic                                 ex_sc_fail;
  logic                                 lr_head;
  logic                                 lr_valid;
  logic                                 lr_push_ready;
  logic [        2:0]                   lr_count;
  logic                                 unused_lr_count;

  // ---------------------------------------------------------------------------------------------
  // D-cache: lookup stages, engine, arrays
  // ---------------------------------------------------------------------------------------------
  ib_dcache #(
      .Cfg      (Cfg),
      .tcm_req_t(tcm_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_dcache (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cache_ctl_i    (cache_ctl_i),
      .dc_busy_o      (dc_busy_o),
      .core_idle_o    (core_idle_o),
      .wr_idle_o      (wr_idle_o),
      .rd_valid_i     (rd_valid_i),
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
      .dcs_valid_i    (dcs_valid_i && !dcs_nc),
      .dcs_req_i      (dcs_req_i),
      .dcs_gnt_o      (c_dcs_gnt),
      .dcs_done_o     (c_dcs_done),
      .dcs_rsp_o      (c_dcs_rsp),
      .evict_valid_o  (evict_valid_o),
      .evict_addr_o   (evict_addr_o),
      .evict_set_o    (evict_set_o),
      .dev_valid_i    (dev_valid_i || ex_valid),
      .pma_i          (pma_i),
      .err_valid_o    (err_valid_o),
      .err_o          (err_o),
      .perf_miss_o    (perf_miss_o),
      .inj_i          (inj_i),
      .inj_done_o     (inj_done_o),
      .inj_tag_done_o (inj_tag_done_o),
      .ms_alloc_o     (ms_alloc),
      .ms_alloc_line_o(ms_alloc_line),
      .ms_alloc_way_o (ms_alloc_way),
      .ms_alloc_word_o(ms_alloc_word),
      .ms_alloc_user_o(ms_alloc_user),
      .ms_store_o     (ms_store),
      .ms_store_row_o (ms_store_row),
      .ms_store_be_o  (ms_store_be),
      .ms_store_data_o(ms_store_data),
      .ms_fb_word_o   (ms_fb_word),
      .fill_row_o     (fill_row),
      .fill_done_o    (fill_done),
      .wb_load_o      (wb_load),
      .wb_load_line_o (wb_load_line),
      .wb_load_index_o(wb_load_index),
      .wb_load_way_o  (wb_load_way),
      .wb_row_valid_o (wb_row_valid),
      .wb_row_o       (wb_row),
      .wb_row_code_o  (wb_row_code),
      .uc_rd_o        (uc_rd),
      .uc_wr_o        (uc_wr),
      .uc_addr_o      (uc_addr),
      .uc_be_o        (uc_be),
      .uc_data_o      (uc_data),
      .uc_user_o      (uc_user),
      .ms_active_i    (ms_active),
      .ms_line_i      (ms_line),
      .ms_way_i       (ms_way),
      .ms_fb_valid_i  (ms_fb_valid),
      .ms_fb_data_i   (ms_fb_data),
      .ms_fb_err_i    (ms_fb_err),
      .ms_fill_req_i  (ms_fill_req),
      .ms_fill_err_i  (ms_fill_err),
      .ms_fill_data_i (ms_fill_data),
      .ms_has_store_i (ms_has_store),
      .wb_copy_i      (wb_copy),
      .wb_copy_index_i(wb_copy_index),
      .wb_copy_way_i  (wb_copy_way),
      .wb_copy_line_i (wb_copy_line),
      .wb_busy_i      (wb_busy),
      .wb_full_i      (wb_full),
      .wb_line_i      (wb_line),
      .wb_index_i     (wbe_copy_index),
      .wb_way_i       (wbe_copy_way),
      .wb_ecc_single_i(wb_ecc_single),
      .wb_ecc_double_i(wb_ecc_double),
      .wb_syndrome_i  (wb_syndrome),
      .uc_idle_i      (uc_idle),
      .uc_wr_owed_i   (uc_wr_owed),
      .uc_rd_done_i   (uc_rd_done),
      .uc_rd_data_i   (uc_rd_data),
      .uc_rd_err_i    (uc_rd_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Routing of the sequenced port: an SC or AMO to non-cacheable AXI memory is an exclusive
  // access of the uncached path, taken once the cache holds no store (wr_idle_o: the last drained
  // store was written, or its uncached write answered); the rest go to the cache. The request
  // is held by the LSU until its grant, so the decision is stable.
  // ---------------------------------------------------------------------------------------------
  dcs_rsp_t ex_rsp;

  always_comb begin
    ex_rsp         = '0;
    ex_rsp.rdata   = ex_rdata;
    ex_rsp.err     = ex_err;
    ex_rsp.sc_fail = ex_sc_fail;
  end

  assign dcs_nc_addr = !cache_ctl_i.dc_en || ib_pma_hit(pma_i, dcs_req_i.addr);
  assign dcs_nc      = ((dcs_req_i.op == DCS_AMO) || (dcs_req_i.op == DCS_SC)) && dcs_nc_addr;
  assign ex_valid    = dcs_valid_i && dcs_nc && wr_idle_o;
  assign dcs_gnt_o   = dcs_nc ? (ex_gnt && wr_idle_o) : c_dcs_gnt;
  assign dcs_done_o  = c_dcs_done || ex_done;
  assign dcs_rsp_o   = ex_done ? ex_rsp : dcs_rsp_t'(c_dcs_rsp);

  // LR flags of the granted reads, in order: every granted read is answered once, in order, and
  // the uncached path reads only for the read answered next, which is the oldest one here.
  ib_fifo #(
      .Depth      (4),
      .T          (logic),
      .FallThrough(1'b0)
  ) u_lr_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rd_valid_i && rd_gnt_o),
      .push_ready_o(lr_push_ready),
      .push_data_i (rd_req_i.lock),
      .pop_valid_o (lr_valid),
      .pop_ready_i (rd_rsp_valid_o),
      .pop_data_o  (lr_head),
      .count_o     (lr_count)
  );

  assign uc_rd_excl      = lr_valid && lr_head;
  assign unused_lr_count = ^lr_count;

  // ---------------------------------------------------------------------------------------------
  // MSHRs, write-back buffer, uncached and device path
  // ---------------------------------------------------------------------------------------------
  for (genvar i = 0; i < Mshrs; i++) begin : g_mshr
    ib_dcache_mshr #(
        .Cfg(Cfg)
    ) u_mshr (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .alloc_i     (ms_alloc[i]),
        .alloc_line_i(ms_alloc_line),
        .alloc_way_i (ms_alloc_way),
        .alloc_word_i(ms_alloc_word),
        .alloc_user_i(ms_alloc_user),
        .store_i     (ms_store[i]),
        .store_row_i (ms_store_row),
        .store_be_i  (ms_store_be),
        .store_data_i(ms_store_data),
        .ar_valid_o  (ms_ar_valid[i]),
        .ar_addr_o   (ms_ar_addr[i]),
        .ar_user_o   (ms_ar_user[i]),
        .ar_gnt_i    (rq_gnt[i]),
        .r_valid_i   (rd_valid[i] || rd_exp[i]),
        .r_data_i    (rd_data),
        .r_err_i     (rd_err || rd_exp[i]),
        .r_last_i    (rd_last || rd_exp[i]),
        .fb_word_i   (ms_fb_word),
        .fb_valid_o  (ms_fb_valid[i]),
        .fb_data_o   (ms_fb_data[i]),
        .fb_err_o    (ms_fb_err[i]),
        .fill_req_o  (ms_fill_req[i]),
        .fill_err_o  (ms_fill_err[i]),
        .fill_row_i  (fill_row),
        .fill_data_o (ms_fill_data[i]),
        .fill_done_i (fill_done[i]),
        .active_o    (ms_active[i]),
        .line_o      (ms_line[i]),
        .way_o       (ms_way[i]),
        .has_store_o (ms_has_store[i]),
        .beat_err_o  (ms_beat_err[i])
    );
  end

  // Write-back lines: a dirty line loads into the lowest idle line. The engine copies one line
  // at a time (its copy lookups and row outputs are shared): no line is loaded while another
  // copies, so at most one line copies and takes the row outputs. wb_full: no line can be loaded.

  always_comb begin
    wbe_load = '0;
    for (int i = WbN - 1; i >= 0; i--) begin
      if (!wb_busy[i]) wbe_load = WbN'(1) << i;
    end
    if (!wb_load) wbe_load = '0;
  end

  assign wb_full = (wb_busy == '1) || (wbe_copy != '0);

  always_comb begin
    wb_copy       = 1'b0;
    wb_copy_index = wbe_copy_index[0];
    wb_copy_way   = wbe_copy_way[0];
    wb_copy_line  = wb_line[0];
    wb_ecc_single = '0;
    wb_ecc_double = '0;
    wb_syndrome   = wbe_syndrome[0];
    for (int unsigned i = 0; i < WbN; i++) begin
      if (wbe_copy[i]) begin
        wb_copy       = 1'b1;
        wb_copy_index = wbe_copy_index[i];
        wb_copy_way   = wbe_copy_way[i];
        wb_copy_line  = wb_line[i];
        wb_ecc_single = wbe_ecc_single[i];
        wb_ecc_double = wbe_ecc_double[i];
        wb_syndrome   = wbe_syndrome[i];
      end
    end
  end

  for (genvar i = 0; i < WbN; i++) begin : g_wbb
    ib_dcache_wbb #(
        .Cfg(Cfg)
    ) u_wbb (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .load_i      (wbe_load[i]),
        .load_line_i (wb_load_line),
        .load_index_i(wb_load_index),
        .load_way_i  (wb_load_way),
        .copy_o      (wbe_copy[i]),
        .copy_index_o(wbe_copy_index[i]),
        .copy_way_o  (wbe_copy_way[i]),
        .row_valid_i (wb_row_valid && wbe_copy[i]),
        .row_i       (wb_row),
        .row_code_i  (wb_row_code),
        .aw_valid_o  (wb_aw_valid[i]),
        .aw_addr_o   (wb_aw_addr[i]),
        .aw_gnt_i    (wq_gnt[i]),
        .w_valid_o   (wb_w_valid[i]),
        .w_data_o    (wb_w_data[i]),
        .w_last_o    (wb_w_last[i]),
        .w_gnt_i     (wd_gnt[i]),
        .b_valid_i   (wr_valid[i] || wr_exp[i]),
        .b_err_i     (wr_err || wr_exp[i]),
        .busy_o      (wb_busy[i]),
        .line_o      (wb_line[i]),
        .ecc_single_o(wbe_ecc_single[i]),
        .ecc_double_o(wbe_ecc_double[i]),
        .syndrome_o  (wbe_syndrome[i]),
        .b_err_o     (wb_b_err[i])
    );
  end

  ib_dcache_uc #(
      .Cfg      (Cfg),
      .dev_req_t(dev_req_t),
      .dev_rsp_t(dev_rsp_t)
  ) u_uc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_i           (uc_rd),
      .rd_addr_i      (uc_addr),
      .rd_user_i      (uc_user),
      .rd_excl_i      (uc_rd_excl),
      .wr_i           (uc_wr),
      .wr_addr_i      (uc_addr),
      .wr_be_i        (uc_be),
      .wr_data_i      (uc_data),
      .wr_user_i      (uc_user),
      .idle_o         (uc_idle),
      .wr_owed_o      (uc_wr_owed),
      .rd_done_o      (uc_rd_done),
      .rd_data_o      (uc_rd_data),
      .rd_err_o       (uc_rd_err),
      .dev_valid_i    (dev_valid_i),
      .dev_req_i      (dev_req_i),
      .dev_ready_o    (dev_ready_o),
      .dev_rsp_valid_o(dev_rsp_valid_o),
      .dev_rsp_o      (dev_rsp_o),
      .ex_valid_i     (ex_valid),
      .ex_amo_i       (dcs_req_i.op == DCS_AMO),
      .ex_amo_op_i    (dcs_req_i.amo_op),
      .ex_addr_i      (dcs_req_i.addr),
      .ex_data_i      (dcs_req_i.wdata),
      .ex_user_i      (dcs_req_i.user),
      .retry_limit_i  (excl_retry_i),
      .ex_gnt_o       (ex_gnt),
      .ex_done_o      (ex_done),
      .ex_rdata_o     (ex_rdata),
      .ex_err_o       (ex_err),
      .ex_sc_fail_o   (ex_sc_fail),
      .ar_valid_o     (uc_ar_valid),
      .ar_addr_o      (uc_ar_addr),
      .ar_size_o      (uc_ar_size),
      .ar_cache_o     (uc_ar_cache),
      .ar_user_o      (uc_ar_user),
      .ar_lock_o      (uc_ar_lock),
      .ar_gnt_i       (rq_gnt[Mshrs]),
      .r_valid_i      (rd_valid[Mshrs] || rd_exp[Mshrs]),
      .r_data_i       (rd_data),
      .r_err_i        (rd_err || rd_exp[Mshrs]),
      .r_exok_i       (rd_exok && !rd_exp[Mshrs]),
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
      .b_valid_i      (wr_valid[WbN] || wr_exp[WbN]),
      .b_err_i        (wr_err || wr_exp[WbN]),
      .b_exok_i       (wr_exok && !wr_exp[WbN]),
      .err_o          (uc_err),
      .err_posted_o   (uc_err_posted),
      .err_addr_o     (uc_err_addr),
      .xerr_o         (uc_xerr),
      .xerr_synd_o    (uc_xerr_synd),
      .excl_fail_o    (excl_fail_o)
  );

  // ---------------------------------------------------------------------------------------------
  // AXI data master and its requesters
  // ---------------------------------------------------------------------------------------------
  // Read requesters 0 .. Mshrs-1: the MSHRs' refills (WRAP burst of one line, critical beat
  // first); Mshrs: the uncached path (single transfer).
  for (genvar i = 0; i < Mshrs; i++) begin : g_rq_mshr
    assign rq_valid[i] = ms_ar_valid[i];
    assign rq_addr[i]  = ms_ar_addr[i];
    assign rq_len[i]   = 8'(Beats - 1);
    assign rq_size[i]  = FullSize;
    assign rq_burst[i] = AXI_BURST_WRAP;
    assign rq_cache[i] = AxCacheWriteBack;
    assign rq_user[i]  = ms_ar_user[i];
    assign rq_lock[i]  = 1'b0;
  end


  assign rq_valid[Mshrs] = uc_ar_valid;
  assign rq_addr[Mshrs]  = uc_ar_addr;
  assign rq_len[Mshrs]   = 8'd0;
  assign rq_size[Mshrs]  = uc_ar_size;
  assign rq_burst[Mshrs] = AXI_BURST_INCR;
  assign rq_cache[Mshrs] = uc_ar_cache;
  assign rq_user[Mshrs]  = uc_ar_user;
  assign rq_lock[Mshrs]  = uc_ar_lock;

  // Write requesters 0 .. WbN-1: the write-back lines (full-strobe INCR burst); WbN: the
  // uncached path.
  for (genvar i = 0; i < WbN; i++) begin : g_wq_wb
    assign wq_valid[i] = wb_aw_valid[i];
    assign wq_addr[i]  = wb_aw_addr[i];
    assign wq_len[i]   = 8'(Beats - 1);
    assign wq_size[i]  = FullSize;
    assign wq_cache[i] = AxCacheWriteBack;
    assign wq_user[i]  = 1'b0;
    assign wq_lock[i]  = 1'b0;
    assign wd_valid[i] = wb_w_valid[i];
    assign wd_data[i]  = wb_w_data[i];
    assign wd_strb[i]  = {AxiSw{1'b1}};
    assign wd_last[i]  = wb_w_last[i];
  end

  assign wq_valid[WbN] = uc_aw_valid;
  assign wq_addr[WbN]  = uc_aw_addr;
  assign wq_len[WbN]   = 8'd0;
  assign wq_size[WbN]  = uc_aw_size;
  assign wq_cache[WbN] = uc_aw_cache;
  assign wq_user[WbN]  = uc_aw_user;
  assign wq_lock[WbN]  = uc_aw_lock;
  assign wd_valid[WbN] = uc_w_valid;
  assign wd_data[WbN]  = uc_w_data;
  assign wd_strb[WbN]  = uc_w_strb;
  assign wd_last[WbN]  = 1'b1;

  ib_axi_dmaster #(
      .Cfg      (Cfg),
      .aw_chan_t(aw_chan_t),
      .w_chan_t (w_chan_t),
      .b_chan_t (b_chan_t),
      .ar_chan_t(ar_chan_t),
      .r_chan_t (r_chan_t)
  ) u_master (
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
      .rq_valid_i     (rq_valid),
      .rq_addr_i      (rq_addr),
      .rq_len_i       (rq_len),
      .rq_size_i      (rq_size),
      .rq_burst_i     (rq_burst),
      .rq_cache_i     (rq_cache),
      .rq_user_i      (rq_user),
      .rq_lock_i      (rq_lock),
      .rq_gnt_o       (rq_gnt),
      .rd_valid_o     (rd_valid),
      .rd_data_o      (rd_data),
      .rd_err_o       (rd_err),
      .rd_exok_o      (rd_exok),
      .rd_last_o      (rd_last),
      .rd_exp_o       (rd_exp),
      .wq_valid_i     (wq_valid),
      .wq_addr_i      (wq_addr),
      .wq_len_i       (wq_len),
      .wq_size_i      (wq_size),
      .wq_cache_i     (wq_cache),
      .wq_user_i      (wq_user),
      .wq_lock_i      (wq_lock),
      .wq_gnt_o       (wq_gnt),
      .wd_valid_i     (wd_valid),
      .wd_data_i      (wd_data),
      .wd_strb_i      (wd_strb),
      .wd_last_i      (wd_last),
      .wd_gnt_o       (wd_gnt),
      .wr_valid_o     (wr_valid),
      .wr_err_o       (wr_err),
      .wr_exok_o      (wr_exok),
      .wr_exp_o       (wr_exp),
      .timeout_limit_i(timeout_limit_i),
      .timeout_force_i(timeout_force_i),
      .timeout_o      (timeout)
  );

  // ---------------------------------------------------------------------------------------------
  // Error events of the data master
  // ---------------------------------------------------------------------------------------------
  if (IbErrAxiDDets != 4 || Mshrs > 2) begin : g_det_err
    $error("ib_dside: event ports: one per data-master requester (two MSHRs at most)");
  end

  // Write-back lines: one event port. Each line completes at most once per write (B or expiry),
  // but two lines may complete with an error in one cycle (a B error and the other ID's expiry,
  // or two expiries). Line 0's event is reported at once and line 1's is held for the next
  // cycle: neither line can complete again in that cycle (a line is loaded and copied before
  // its next AW), so no event is lost and the held one is never overwritten.
  logic                    wb_ev_valid;
  ib_err_event_t           wb_ev;
  logic                    wb_hold_q;
  ib_err_event_t           wb_hold_ev_q;
  ib_err_event_t [WbN-1:0] wbe_ev;
  logic                    wb_hold_set;

  always_comb begin
    for (int unsigned i = 0; i < WbN; i++) begin
      wbe_ev[i]           = '0;
      wbe_ev[i].src       = ESRC_AXI_D;
      wbe_ev[i].kind      = wr_exp[i] ? EKIND_TIMEOUT : EKIND_BUS;
      wbe_ev[i].cls       = ECLS_FATAL;
      wbe_ev[i].addr      = {wb_line[i], 5'b00000};
      wbe_ev[i].requester = EREQ_DRAIN;
    end
  end

  always_comb begin
    wb_ev_valid = wb_hold_q;
    wb_ev       = wb_hold_ev_q;
    for (int i = WbN - 1; i >= 0; i--) begin
      if (wb_b_err[i]) begin
        wb_ev_valid = 1'b1;
        wb_ev       = wbe_ev[i];
      end
    end
  end

  assign wb_hold_set = (WbN > 1) && (wb_b_err == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wb_hold_q <= 1'b0;
    else wb_hold_q <= wb_hold_set;
  end

  always_ff @(posedge clk_i) begin
    if (wb_hold_set) wb_hold_ev_q <= wbe_ev[WbN-1];
  end

  // Data master: bus errors and timeouts of refills, the uncached path and write-backs. A failed
  // beat of a refill holding a committed store and any write error lose data: fatal.
  logic          [Mshrs+1:0] axi_ev;
  ib_err_event_t [Mshrs+1:0] axi_ev_d;

  always_comb begin
    for (int unsigned i = 0; i < Mshrs + 2; i++) begin
      axi_ev_d[i]      = '0;
      axi_ev_d[i].src  = ESRC_AXI_D;
      axi_ev_d[i].kind = EKIND_BUS;
    end
    for (int unsigned i = 0; i < Mshrs; i++) begin
      axi_ev[i]             = ms_beat_err[i];
      axi_ev_d[i].kind      = rd_exp[i] ? EKIND_TIMEOUT : EKIND_BUS;
      axi_ev_d[i].cls       = ms_has_store[i] ? ECLS_FATAL : ECLS_UNCORRECTED;
      axi_ev_d[i].addr      = {ms_line[i], 5'b00000};
      axi_ev_d[i].requester = ms_has_store[i] ? EREQ_DRAIN : EREQ_CORE_A;
    end
    // The uncached path: a bus error or timeout, or an exclusive access that ended without
    // EXOKAY (never in the same cycle: the latter needs an OKAY response).
    axi_ev[Mshrs]             = uc_err || uc_xerr;
    axi_ev_d[Mshrs].kind      = (rd_exp[Mshrs] || wr_exp[WbN]) ? EKIND_TIMEOUT : EKIND_BUS;
    axi_ev_d[Mshrs].cls       = uc_err_posted ? ECLS_FATAL : ECLS_UNCORRECTED;
    axi_ev_d[Mshrs].addr      = uc_err_addr;
    axi_ev_d[Mshrs].requester = uc_err_posted ? EREQ_DRAIN : EREQ_CORE_A;
    axi_ev_d[Mshrs].syndrome  = uc_xerr ? IbSyndW'(uc_xerr_synd) : '0;
    axi_ev[Mshrs+1]           = wb_ev_valid;
    axi_ev_d[Mshrs+1]         = wb_ev;
  end

  // One port per requester: MSHR 0 .. Mshrs-1, then the uncached path and the write-back
  // buffer on the last two ports (a configuration with one MSHR leaves port 1 unused).
  always_comb begin
    axi_err_valid_o = '0;
    axi_err_o       = '0;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      axi_err_valid_o[i] = axi_ev[i];
      axi_err_o[i]       = axi_ev_d[i];
    end
    for (int unsigned i = 0; i < 2; i++) begin
      axi_err_valid_o[IbErrAxiDDets-2+i] = axi_ev[Mshrs+i];
      axi_err_o[IbErrAxiDDets-2+i]       = axi_ev_d[Mshrs+i];
    end
  end

  // The timeout pulse is reported through the requesters' completions above.
  logic unused_timeout;
  assign unused_timeout = timeout;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_wb_copy_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wbe_copy));
  a_wb_load_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_load |-> !wb_full);
  a_wb_load_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wbe_load));
  // A held write-back event is never overwritten and never meets a new one.
  a_wb_hold_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_hold_q |-> wb_b_err == '0);
  // The LR flag queue never overflows (the cache holds at most three reads) and answers only
  // granted reads.
  a_lr_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i && rd_gnt_o |-> lr_push_ready);
  a_lr_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_o |-> lr_valid);
  a_uc_xerr_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(uc_err && uc_xerr));
  // An exclusive SC or AMO and the cache's sequenced operation never answer together.
  a_dcs_done_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(c_dcs_done && ex_done));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dside
