// ib_dcache: D-cache of Ibadan-CPU with its uncached and device paths and the AXI4 data master.
// Function: write-back, write-allocate, set-associative cache of 32-byte lines (SECDED data,
//   parity tags, pseudo-LRU), behind the LSU's read port (loads, LR), drain port (committed
//   stores) and sequenced port (AMO, SC, cache-block operations, FENCE.I clean); whole-cache
//   clean, invalidate and flush walks from the cache control; MSHRs with critical-word-first
//   refill, a write-back buffer, the uncached path (AXI memory while disabled, AXI device
//   accesses from the device bridge); error events of the cache and of the data master.
//   Instances: ib_dcache_ctrl (lookup stages, with ib_dcache_lookup), ib_dcache_eng (engine,
//   walk), ib_dcache_arrays, ib_dcache_mshr (Cfg.DcacheMshrs), ib_dcache_wbb, ib_dcache_uc,
//   ib_axi_dmaster.
// Latency: read hit answered the cycle after the grant; miss from the fill buffer two cycles
//   after the critical beat's R handshake; see the specification chapter for every path.
// Handshakes: LSU ports valid/gnt (read answers in order), device port valid/ready with a
//   one-cycle answer, AXI4 valid/ready.
`include "ib_axi_typedef.svh"

module ib_dcache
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
    localparam int unsigned Ways      = Cfg.DcacheWays,
    localparam int unsigned Mshrs     = Cfg.DcacheMshrs,
    localparam int unsigned IndexW    = dc_index_w(Cfg),
    localparam int unsigned TagW      = dc_tag_w(Cfg),
    localparam int unsigned TagEW     = TagW + 1,
    localparam int unsigned AxiDw     = Cfg.AxiDataWidth,
    localparam int unsigned AxiSw     = AxiDw / 8
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Cache control
    input  ib_cache_ctl_t        cache_ctl_i,
    output logic                 dc_busy_o,
    output logic                 core_idle_o,      // no core request or answer outstanding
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

  if (Cfg.CacheLineBytes != DcLineBytes) begin : g_chk_line
    $error("ib_dcache: CacheLineBytes must be 32");
  end
  if (Mshrs < 1 || Mshrs > 2) begin : g_chk_mshrs
    $error("ib_dcache: DcacheMshrs must be 1 or 2");
  end
  if (Cfg.DcacheBytes < Ways * DcLineBytes * 2) begin : g_chk_size
    $error("ib_dcache: DcacheBytes too small for the ways");
  end

  localparam int unsigned Beats = (DcLineBytes * 8) / AxiDw;
  localparam logic [2:0] FullSize = 3'($clog2(AxiSw));
  localparam int unsigned NRd = Mshrs + 1;

  // ---------------------------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------------------------
  logic                                         l0_tag_rd;
  logic                                         l0_data_rd;
  logic [ IndexW-1:0]                           l0_index;
  logic [ DcRowW-1:0]                           l0_row;
  logic [   Ways-1:0][  TagEW-1:0]              tag_rdata;
  logic [   Ways-1:0][        1:0][DcCodeW-1:0] data_rdata;
  logic [   Ways-1:0]                           eng_tag_we;
  logic [ IndexW-1:0]                           eng_tag_windex;
  logic [  TagEW-1:0]                           eng_tag_wdata;
  logic [   Ways-1:0][        1:0]              eng_data_we;
  logic [ IndexW-1:0]                           eng_data_windex;
  logic [ DcRowW-1:0]                           eng_data_wrow;
  logic [        1:0][DcCodeW-1:0]              eng_data_wdata;
  logic [   Ways-1:0][        1:0]              st_we;
  logic [ IndexW-1:0]                           st_windex;
  logic [ DcRowW-1:0]                           st_wrow;
  logic [DcCodeW-1:0]                           st_wcode;
  logic [   Ways-1:0][        1:0]              data_we;
  logic [ IndexW-1:0]                           data_windex;
  logic [ DcRowW-1:0]                           data_wrow;
  logic [        1:0][DcCodeW-1:0]              data_wdata;
  logic [   Ways-1:0]                           st_valid;
  logic [   Ways-1:0]                           st_dirty;
  logic [        1:0]                           plru_victim;
  logic                                         any_dirty;
  logic                                         a_en;
  logic [ IndexW-1:0]                           a_index;
  logic [        1:0]                           a_way;
  logic                                         a_valid_we;
  logic                                         a_valid;
  logic                                         a_dirty_we;
  logic                                         a_dirty;
  logic                                         a_touch;
  logic                                         b_en;
  logic [ IndexW-1:0]                           b_index;
  logic [        1:0]                           b_way;
  logic                                         b_valid_we;
  logic                                         b_valid;
  logic                                         b_dirty_we;
  logic                                         b_dirty;
  logic                                         b_touch;

  // The lookup stage's store write and the engine's writes never fall in the same cycle (the
  // engine starts only while L1 writes nothing).
  always_comb begin
    data_we = st_we | eng_data_we;
    if (st_we != '0) begin
      data_windex = st_windex;
      data_wrow   = st_wrow;
      data_wdata  = {st_wcode, st_wcode};
    end else begin
      data_windex = eng_data_windex;
      data_wrow   = eng_data_wrow;
      data_wdata  = eng_data_wdata;
    end
  end

  // Error injection on the write data of the RAMs.
  logic [      1:0][DcCodeW-1:0] data_wdata_inj;
  logic [TagEW-1:0]              tag_wdata_inj;

  ib_dcache_inject #(
      .Cfg(Cfg)
  ) u_inject (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .data_arm_i  (inj_i.dc_arm),
      .mask_i      (inj_i.flip_mask),
      .tag_arm_i   (inj_i.dc_tag_arm),
      .data_done_o (inj_done_o),
      .tag_done_o  (inj_tag_done_o),
      .data_we_i   (data_we),
      .data_wdata_i(data_wdata),
      .data_wdata_o(data_wdata_inj),
      .tag_we_i    (eng_tag_we),
      .tag_wdata_i (eng_tag_wdata),
      .tag_wdata_o (tag_wdata_inj)
  );

  ib_dcache_arrays #(
      .Cfg(Cfg)
  ) u_arrays (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tag_rd_i     (l0_tag_rd),
      .data_rd_i    (l0_data_rd),
      .rd_index_i   (l0_index),
      .rd_row_i     (l0_row),
      .tag_o        (tag_rdata),
      .data_o       (data_rdata),
      .tag_we_i     (eng_tag_we),
      .tag_windex_i (eng_tag_windex),
      .tag_wdata_i  (tag_wdata_inj),
      .data_we_i    (data_we),
      .data_windex_i(data_windex),
      .data_wrow_i  (data_wrow),
      .data_wdata_i (data_wdata_inj),
      .valid_o      (st_valid),
      .dirty_o      (st_dirty),
      .plru_victim_o(plru_victim),
      .any_dirty_o  (any_dirty),
      .a_en_i       (a_en),
      .a_index_i    (a_index),
      .a_way_i      (a_way),
      .a_valid_we_i (a_valid_we),
      .a_valid_i    (a_valid),
      .a_dirty_we_i (a_dirty_we),
      .a_dirty_i    (a_dirty),
      .a_touch_i    (a_touch),
      .b_en_i       (b_en),
      .b_index_i    (b_index),
      .b_way_i      (b_way),
      .b_valid_we_i (b_valid_we),
      .b_valid_i    (b_valid),
      .b_dirty_we_i (b_dirty_we),
      .b_dirty_i    (b_dirty),
      .b_touch_i    (b_touch)
  );

  // ---------------------------------------------------------------------------------------------
  // Nets between the lookup stages, the engine, the MSHRs and the buffers
  // ---------------------------------------------------------------------------------------------
  logic                                     eng_busy;
  logic                                     eng_copy;
  logic          [ IndexW-1:0]              eng_copy_index;
  logic          [ DcRowW-1:0]              eng_copy_row;
  logic          [        1:0]              eng_copy_way;
  logic                                     l1_writes;
  logic                                     amo;
  logic          [       31:0]              amo_old;
  logic          [       31:0]              amo_src;
  ib_amo_op_e                               amo_op;
  logic          [ IndexW-1:0]              amo_index;
  logic          [ DcRowW-1:0]              amo_row;
  logic                                     amo_half;
  logic          [        1:0]              amo_way;
  logic                                     scrub;
  logic          [ IndexW-1:0]              scrub_index;
  logic          [ DcRowW-1:0]              scrub_row;
  logic                                     scrub_half;
  logic          [        1:0]              scrub_way;
  logic          [       31:0]              scrub_word;
  logic                                     scrub_take;
  logic                                     scrub_cancel;
  logic                                     walk_active;
  logic                                     walk_step;
  logic          [ IndexW-1:0]              walk_set;
  logic          [        1:0]              walk_way;
  dc_walk_op_e                              walk_op;
  logic                                     walk_go;
  logic                                     walk_done;
  logic                                     walk_start_seq;
  logic                                     walk_start;
  dc_walk_op_e                              walk_start_op;
  logic          [  Mshrs-1:0]              fill_done;
  logic          [ DcRowW-1:0]              fill_row;
  logic          [  Mshrs-1:0]              ms_alloc;
  logic          [DcLineW-1:0]              ms_alloc_line;
  logic          [        1:0]              ms_alloc_way;
  logic          [        2:0]              ms_alloc_word;
  logic                                     ms_alloc_user;
  logic          [  Mshrs-1:0]              ms_store;
  logic          [ DcRowW-1:0]              ms_store_row;
  logic          [        7:0]              ms_store_be;
  logic          [       63:0]              ms_store_data;
  logic          [  Mshrs-1:0]              ms_active;
  logic          [  Mshrs-1:0][DcLineW-1:0] ms_line;
  logic          [  Mshrs-1:0][        1:0] ms_way;
  logic          [        2:0]              ms_fb_word;
  logic          [  Mshrs-1:0]              ms_fb_valid;
  logic          [  Mshrs-1:0][       31:0] ms_fb_data;
  logic          [  Mshrs-1:0]              ms_fb_err;
  logic          [  Mshrs-1:0]              ms_fill_req;
  logic          [  Mshrs-1:0]              ms_fill_err;
  logic          [  Mshrs-1:0][       63:0] ms_fill_data;
  logic          [  Mshrs-1:0]              ms_has_store;
  logic          [  Mshrs-1:0]              ms_beat_err;
  logic          [  Mshrs-1:0]              ms_ar_valid;
  logic          [  Mshrs-1:0][       31:0] ms_ar_addr;
  logic          [  Mshrs-1:0]              ms_ar_user;
  logic                                     wb_load;
  logic          [DcLineW-1:0]              wb_load_line;
  logic          [ IndexW-1:0]              wb_load_index;
  logic          [        1:0]              wb_load_way;
  logic                                     wb_copy;
  logic          [ IndexW-1:0]              wb_copy_index;
  logic          [        1:0]              wb_copy_way;
  logic                                     wb_row_valid;
  logic          [ DcRowW-1:0]              wb_row;
  logic          [        1:0][DcCodeW-1:0] wb_row_code;
  logic                                     wb_busy;
  logic          [DcLineW-1:0]              wb_line;
  logic          [        1:0]              wb_ecc_single;
  logic          [        1:0]              wb_ecc_double;
  logic          [        1:0][        6:0] wb_syndrome;
  logic                                     wb_b_err;
  logic                                     uc_idle;
  logic                                     uc_rd;
  logic                                     uc_wr;
  logic          [       31:0]              uc_addr;
  logic          [        7:0]              uc_be;
  logic          [       63:0]              uc_data;
  logic                                     uc_user;
  logic                                     uc_rd_done;
  logic          [       31:0]              uc_rd_data;
  logic                                     uc_rd_err;
  logic                                     uc_err;
  logic                                     uc_err_posted;
  logic          [       31:0]              uc_err_addr;
  logic                                     l1_ev_valid;
  ib_err_event_t                            l1_ev;
  logic                                     perf_wait;
  logic                                     ctrl_stores_held;
  logic                                     ctrl_core_idle;

  // Whole-cache operations from the cache control, and the FENCE.I clean of the sequenced port.
  logic                                     ctl_walk;
  dc_walk_op_e                              ctl_walk_op;

  always_comb begin
    ctl_walk    = cache_ctl_i.dc_op_valid;
    ctl_walk_op = WALK_CLEAN;
    unique case (cache_ctl_i.dc_op)
      COP_DC_CLEAN: ctl_walk_op = WALK_CLEAN;
      COP_DC_INVAL: ctl_walk_op = WALK_INVAL;
      COP_DC_FLUSH: ctl_walk_op = WALK_FLUSH;
      default:      ctl_walk = 1'b0;
    endcase
  end

  // A whole-cache operation of the cache control waits until the cache holds no store (a drain
  // request, a store waiting for its replay or in an MSHR's overlay), so that the walk sees every
  // store drained before it; it shows as busy meanwhile. A second request merges (flush when the
  // operations differ).
  logic        walk_req_q;
  dc_walk_op_e walk_req_op_q;
  logic        walk_req_go;
  logic        stores_held;

  assign walk_req_go = walk_req_q && !stores_held && !st_valid_i && !walk_start_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_req_q    <= 1'b0;
      walk_req_op_q <= WALK_CLEAN;
    end else if (ctl_walk) begin
      walk_req_q <= 1'b1;
      walk_req_op_q <= (!walk_req_q || walk_req_go || (walk_req_op_q == ctl_walk_op)) ? ctl_walk_op
                                                                                     : WALK_FLUSH;
    end else if (walk_req_go) begin
      walk_req_q <= 1'b0;
    end
  end

  assign walk_start    = walk_req_go || walk_start_seq;
  assign walk_start_op = walk_req_go ? walk_req_op_q : WALK_CLEAN;
  assign dc_busy_o     = walk_active || walk_req_q;
  assign core_idle_o   = ctrl_core_idle && !stores_held && !dc_busy_o;

  // ---------------------------------------------------------------------------------------------
  // Lookup stages
  // ---------------------------------------------------------------------------------------------
  ib_dcache_ctrl #(
      .Cfg      (Cfg),
      .tcm_req_t(tcm_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dc_en_i         (cache_ctl_i.dc_en),
      .rd_valid_i      (rd_valid_i),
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
      .dcs_valid_i     (dcs_valid_i),
      .dcs_req_i       (dcs_req_i),
      .dcs_gnt_o       (dcs_gnt_o),
      .dcs_done_o      (dcs_done_o),
      .dcs_rsp_o       (dcs_rsp_o),
      .evict_valid_o   (evict_valid_o),
      .evict_addr_o    (evict_addr_o),
      .evict_set_o     (evict_set_o),
      .l0_tag_rd_o     (l0_tag_rd),
      .l0_data_rd_o    (l0_data_rd),
      .l0_index_o      (l0_index),
      .l0_row_o        (l0_row),
      .tag_i           (tag_rdata),
      .data_i          (data_rdata),
      .valid_i         (st_valid),
      .dirty_i         (st_dirty),
      .plru_victim_i   (plru_victim),
      .any_dirty_i     (any_dirty),
      .st_we_o         (st_we),
      .st_windex_o     (st_windex),
      .st_wrow_o       (st_wrow),
      .st_wcode_o      (st_wcode),
      .a_en_o          (a_en),
      .a_index_o       (a_index),
      .a_way_o         (a_way),
      .a_valid_we_o    (a_valid_we),
      .a_valid_o       (a_valid),
      .a_dirty_we_o    (a_dirty_we),
      .a_dirty_o       (a_dirty),
      .a_touch_o       (a_touch),
      .eng_busy_i      (eng_busy),
      .eng_copy_i      (eng_copy),
      .eng_copy_index_i(eng_copy_index),
      .eng_copy_row_i  (eng_copy_row),
      .eng_copy_way_i  (eng_copy_way),
      .l1_writes_o     (l1_writes),
      .amo_o           (amo),
      .amo_old_o       (amo_old),
      .amo_src_o       (amo_src),
      .amo_op_o        (amo_op),
      .amo_index_o     (amo_index),
      .amo_row_o       (amo_row),
      .amo_half_o      (amo_half),
      .amo_way_o       (amo_way),
      .scrub_o         (scrub),
      .scrub_index_o   (scrub_index),
      .scrub_row_o     (scrub_row),
      .scrub_half_o    (scrub_half),
      .scrub_way_o     (scrub_way),
      .scrub_word_o    (scrub_word),
      .scrub_take_i    (scrub_take),
      .scrub_cancel_i  (scrub_cancel),
      .walk_active_i   (walk_active),
      .walk_step_i     (walk_step),
      .walk_set_i      (walk_set),
      .walk_way_i      (walk_way),
      .walk_op_i       (walk_op),
      .walk_go_o       (walk_go),
      .walk_done_o     (walk_done),
      .walk_start_o    (walk_start_seq),
      .fill_done_i     (fill_done),
      .ms_alloc_o      (ms_alloc),
      .ms_line_o       (ms_alloc_line),
      .ms_way_o        (ms_alloc_way),
      .ms_word_o       (ms_alloc_word),
      .ms_user_o       (ms_alloc_user),
      .ms_store_o      (ms_store),
      .ms_store_row_o  (ms_store_row),
      .ms_store_be_o   (ms_store_be),
      .ms_store_data_o (ms_store_data),
      .ms_active_i     (ms_active),
      .ms_line_i       (ms_line),
      .ms_way_i        (ms_way),
      .ms_fb_word_o    (ms_fb_word),
      .ms_fb_valid_i   (ms_fb_valid),
      .ms_fb_data_i    (ms_fb_data),
      .ms_fb_err_i     (ms_fb_err),
      .ms_fill_err_i   (ms_fill_err),
      .wb_load_o       (wb_load),
      .wb_load_line_o  (wb_load_line),
      .wb_load_index_o (wb_load_index),
      .wb_load_way_o   (wb_load_way),
      .wb_row_valid_o  (wb_row_valid),
      .wb_row_o        (wb_row),
      .wb_row_code_o   (wb_row_code),
      .wb_busy_i       (wb_busy),
      .wb_line_i       (wb_line),
      .uc_idle_i       (uc_idle),
      .dev_valid_i     (dev_valid_i),
      .uc_rd_o         (uc_rd),
      .uc_wr_o         (uc_wr),
      .uc_addr_o       (uc_addr),
      .uc_be_o         (uc_be),
      .uc_data_o       (uc_data),
      .uc_user_o       (uc_user),
      .uc_rd_done_i    (uc_rd_done),
      .uc_rd_data_i    (uc_rd_data),
      .uc_rd_err_i     (uc_rd_err),
      .ev_valid_o      (l1_ev_valid),
      .ev_o            (l1_ev),
      .perf_miss_o     (perf_miss_o),
      .perf_wait_o     (perf_wait),
      .stores_held_o   (ctrl_stores_held),
      .core_idle_o     (ctrl_core_idle)
  );

  assign stores_held = ctrl_stores_held || ((ms_active & ms_has_store) != '0);

  // ---------------------------------------------------------------------------------------------
  // Maintenance engine
  // ---------------------------------------------------------------------------------------------
  ib_dcache_eng #(
      .Cfg(Cfg)
  ) u_eng (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .l1_writes_i    (l1_writes),
      .busy_o         (eng_busy),
      .amo_i          (amo),
      .amo_old_i      (amo_old),
      .amo_src_i      (amo_src),
      .amo_op_i       (amo_op),
      .amo_index_i    (amo_index),
      .amo_row_i      (amo_row),
      .amo_half_i     (amo_half),
      .amo_way_i      (amo_way),
      .scrub_i        (scrub),
      .scrub_index_i  (scrub_index),
      .scrub_row_i    (scrub_row),
      .scrub_half_i   (scrub_half),
      .scrub_way_i    (scrub_way),
      .scrub_word_i   (scrub_word),
      .scrub_take_o   (scrub_take),
      .scrub_cancel_o (scrub_cancel),
      .wb_copy_i      (wb_copy),
      .wb_copy_index_i(wb_copy_index),
      .wb_copy_way_i  (wb_copy_way),
      .copy_o         (eng_copy),
      .copy_index_o   (eng_copy_index),
      .copy_row_o     (eng_copy_row),
      .copy_way_o     (eng_copy_way),
      .ms_fill_req_i  (ms_fill_req),
      .ms_fill_err_i  (ms_fill_err),
      .ms_has_store_i (ms_has_store),
      .ms_line_i      (ms_line),
      .ms_way_i       (ms_way),
      .ms_fill_data_i (ms_fill_data),
      .fill_row_o     (fill_row),
      .fill_done_o    (fill_done),
      .tag_we_o       (eng_tag_we),
      .tag_windex_o   (eng_tag_windex),
      .tag_wdata_o    (eng_tag_wdata),
      .data_we_o      (eng_data_we),
      .data_windex_o  (eng_data_windex),
      .data_wrow_o    (eng_data_wrow),
      .data_wdata_o   (eng_data_wdata),
      .b_en_o         (b_en),
      .b_index_o      (b_index),
      .b_way_o        (b_way),
      .b_valid_we_o   (b_valid_we),
      .b_valid_o      (b_valid),
      .b_dirty_we_o   (b_dirty_we),
      .b_dirty_o      (b_dirty),
      .b_touch_o      (b_touch),
      .walk_start_i   (walk_start),
      .walk_op_i      (walk_start_op),
      .walk_go_i      (walk_go),
      .walk_done_i    (walk_done),
      .walk_active_o  (walk_active),
      .walk_step_o    (walk_step),
      .walk_set_o     (walk_set),
      .walk_way_o     (walk_way),
      .walk_op_o      (walk_op)
  );

  // ---------------------------------------------------------------------------------------------
  // AXI data master and its requesters
  // ---------------------------------------------------------------------------------------------
  logic [  NRd-1:0]            rq_valid;
  logic [  NRd-1:0][     31:0] rq_addr;
  logic [  NRd-1:0][      7:0] rq_len;
  logic [  NRd-1:0][      2:0] rq_size;
  logic [  NRd-1:0][      1:0] rq_burst;
  logic [  NRd-1:0][      3:0] rq_cache;
  logic [  NRd-1:0]            rq_user;
  logic [  NRd-1:0]            rq_gnt;
  logic [  NRd-1:0]            rd_valid;
  logic [AxiDw-1:0]            rd_data;
  logic                        rd_err;
  logic                        rd_last;
  logic [  NRd-1:0]            rd_exp;
  logic [      1:0]            wq_valid;
  logic [      1:0][     31:0] wq_addr;
  logic [      1:0][      7:0] wq_len;
  logic [      1:0][      2:0] wq_size;
  logic [      1:0][      3:0] wq_cache;
  logic [      1:0]            wq_user;
  logic [      1:0]            wq_gnt;
  logic [      1:0]            wd_valid;
  logic [      1:0][AxiDw-1:0] wd_data;
  logic [      1:0][AxiSw-1:0] wd_strb;
  logic [      1:0]            wd_last;
  logic [      1:0]            wd_gnt;
  logic [      1:0]            wr_valid;
  logic                        wr_err;
  logic [      1:0]            wr_exp;
  logic                        timeout;
  logic                        wb_aw_valid;
  logic [     31:0]            wb_aw_addr;
  logic                        wb_w_valid;
  logic [AxiDw-1:0]            wb_w_data;
  logic                        wb_w_last;
  logic                        uc_ar_valid;
  logic [     31:0]            uc_ar_addr;
  logic [      2:0]            uc_ar_size;
  logic [      3:0]            uc_ar_cache;
  logic                        uc_ar_user;
  logic                        uc_aw_valid;
  logic [     31:0]            uc_aw_addr;
  logic [      2:0]            uc_aw_size;
  logic [      3:0]            uc_aw_cache;
  logic                        uc_aw_user;
  logic                        uc_w_valid;
  logic [AxiDw-1:0]            uc_w_data;
  logic [AxiSw-1:0]            uc_w_strb;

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

    assign rq_valid[i] = ms_ar_valid[i];
    assign rq_addr[i]  = ms_ar_addr[i];
    assign rq_len[i]   = 8'(Beats - 1);
    assign rq_size[i]  = FullSize;
    assign rq_burst[i] = AXI_BURST_WRAP;
    assign rq_cache[i] = AxCacheWriteBack;
    assign rq_user[i]  = ms_ar_user[i];
  end

  ib_dcache_wbb #(
      .Cfg(Cfg)
  ) u_wbb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (wb_load),
      .load_line_i (wb_load_line),
      .load_index_i(wb_load_index),
      .load_way_i  (wb_load_way),
      .copy_o      (wb_copy),
      .copy_index_o(wb_copy_index),
      .copy_way_o  (wb_copy_way),
      .row_valid_i (wb_row_valid),
      .row_i       (wb_row),
      .row_code_i  (wb_row_code),
      .aw_valid_o  (wb_aw_valid),
      .aw_addr_o   (wb_aw_addr),
      .aw_gnt_i    (wq_gnt[0]),
      .w_valid_o   (wb_w_valid),
      .w_data_o    (wb_w_data),
      .w_last_o    (wb_w_last),
      .w_gnt_i     (wd_gnt[0]),
      .b_valid_i   (wr_valid[0] || wr_exp[0]),
      .b_err_i     (wr_err || wr_exp[0]),
      .busy_o      (wb_busy),
      .line_o      (wb_line),
      .ecc_single_o(wb_ecc_single),
      .ecc_double_o(wb_ecc_double),
      .syndrome_o  (wb_syndrome),
      .b_err_o     (wb_b_err)
  );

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
      .wr_i           (uc_wr),
      .wr_addr_i      (uc_addr),
      .wr_be_i        (uc_be),
      .wr_data_i      (uc_data),
      .wr_user_i      (uc_user),
      .idle_o         (uc_idle),
      .rd_done_o      (uc_rd_done),
      .rd_data_o      (uc_rd_data),
      .rd_err_o       (uc_rd_err),
      .dev_valid_i    (dev_valid_i),
      .dev_req_i      (dev_req_i),
      .dev_ready_o    (dev_ready_o),
      .dev_rsp_valid_o(dev_rsp_valid_o),
      .dev_rsp_o      (dev_rsp_o),
      .ar_valid_o     (uc_ar_valid),
      .ar_addr_o      (uc_ar_addr),
      .ar_size_o      (uc_ar_size),
      .ar_cache_o     (uc_ar_cache),
      .ar_user_o      (uc_ar_user),
      .ar_gnt_i       (rq_gnt[Mshrs]),
      .r_valid_i      (rd_valid[Mshrs] || rd_exp[Mshrs]),
      .r_data_i       (rd_data),
      .r_err_i        (rd_err || rd_exp[Mshrs]),
      .aw_valid_o     (uc_aw_valid),
      .aw_addr_o      (uc_aw_addr),
      .aw_size_o      (uc_aw_size),
      .aw_cache_o     (uc_aw_cache),
      .aw_user_o      (uc_aw_user),
      .aw_gnt_i       (wq_gnt[1]),
      .w_valid_o      (uc_w_valid),
      .w_data_o       (uc_w_data),
      .w_strb_o       (uc_w_strb),
      .w_gnt_i        (wd_gnt[1]),
      .b_valid_i      (wr_valid[1] || wr_exp[1]),
      .b_err_i        (wr_err || wr_exp[1]),
      .err_o          (uc_err),
      .err_posted_o   (uc_err_posted),
      .err_addr_o     (uc_err_addr)
  );

  assign rq_valid[Mshrs] = uc_ar_valid;
  assign rq_addr[Mshrs]  = uc_ar_addr;
  assign rq_len[Mshrs]   = 8'd0;
  assign rq_size[Mshrs]  = uc_ar_size;
  assign rq_burst[Mshrs] = AXI_BURST_INCR;
  assign rq_cache[Mshrs] = uc_ar_cache;
  assign rq_user[Mshrs]  = uc_ar_user;

  // Write requester 0: write-back buffer (full-strobe INCR burst); 1: uncached path.
  assign wq_valid        = {uc_aw_valid, wb_aw_valid};
  assign wq_addr         = {uc_aw_addr, wb_aw_addr};
  assign wq_len          = {8'd0, 8'(Beats - 1)};
  assign wq_size         = {uc_aw_size, FullSize};
  assign wq_cache        = {uc_aw_cache, AxCacheWriteBack};
  assign wq_user         = {uc_aw_user, 1'b0};
  assign wd_valid        = {uc_w_valid, wb_w_valid};
  assign wd_data         = {uc_w_data, wb_w_data};
  assign wd_strb         = {uc_w_strb, {AxiSw{1'b1}}};
  assign wd_last         = {1'b1, wb_w_last};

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
      .rq_gnt_o       (rq_gnt),
      .rd_valid_o     (rd_valid),
      .rd_data_o      (rd_data),
      .rd_err_o       (rd_err),
      .rd_last_o      (rd_last),
      .rd_exp_o       (rd_exp),
      .wq_valid_i     (wq_valid),
      .wq_addr_i      (wq_addr),
      .wq_len_i       (wq_len),
      .wq_size_i      (wq_size),
      .wq_cache_i     (wq_cache),
      .wq_user_i      (wq_user),
      .wq_gnt_o       (wq_gnt),
      .wd_valid_i     (wd_valid),
      .wd_data_i      (wd_data),
      .wd_strb_i      (wd_strb),
      .wd_last_i      (wd_last),
      .wd_gnt_o       (wd_gnt),
      .wr_valid_o     (wr_valid),
      .wr_err_o       (wr_err),
      .wr_exp_o       (wr_exp),
      .timeout_limit_i(timeout_limit_i),
      .timeout_force_i(timeout_force_i),
      .timeout_o      (timeout)
  );

  // ---------------------------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------------------------
  // D-cache: the lookup stage's event on port 0, each half of the write-back buffer's row copy
  // on ports 1 and 2 (word address of the half).
  if (IbErrDcDets != 3 || IbErrAxiDDets != 4 || Mshrs > 2) begin : g_det_err
    $error("ib_dcache: event ports: 3 D-cache detectors, one per data-master requester");
  end

  always_comb begin
    err_valid_o[0] = l1_ev_valid;
    err_o[0]       = l1_ev;
    for (int unsigned h = 0; h < 2; h++) begin
      err_valid_o[1+h]     = wb_ecc_single[h] || wb_ecc_double[h];
      err_o[1+h]           = '0;
      err_o[1+h].src       = ESRC_DCACHE;
      err_o[1+h].kind      = wb_ecc_double[h] ? EKIND_ECC_DOUBLE : EKIND_ECC_SINGLE;
      err_o[1+h].cls       = wb_ecc_double[h] ? ECLS_FATAL : ECLS_CORRECTED;
      err_o[1+h].requester = EREQ_SCRUB;
      err_o[1+h].addr      = {wb_line, wb_row, 1'(h), 2'b00};
      err_o[1+h].syndrome  = wb_syndrome[h];
    end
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
    axi_ev[Mshrs]               = uc_err;
    axi_ev_d[Mshrs].kind        = (rd_exp[Mshrs] || wr_exp[1]) ? EKIND_TIMEOUT : EKIND_BUS;
    axi_ev_d[Mshrs].cls         = uc_err_posted ? ECLS_FATAL : ECLS_UNCORRECTED;
    axi_ev_d[Mshrs].addr        = uc_err_addr;
    axi_ev_d[Mshrs].requester   = uc_err_posted ? EREQ_DRAIN : EREQ_CORE_A;
    axi_ev[Mshrs+1]             = wb_b_err;
    axi_ev_d[Mshrs+1].kind      = wr_exp[0] ? EKIND_TIMEOUT : EKIND_BUS;
    axi_ev_d[Mshrs+1].cls       = ECLS_FATAL;
    axi_ev_d[Mshrs+1].addr      = {wb_line, 5'b00000};
    axi_ev_d[Mshrs+1].requester = EREQ_DRAIN;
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

  // The timeout pulse is reported through the requesters' completions above; the I-cache fields
  // of the cache control and the injection arms of other targets belong to other units.
  logic unused_ctl;
  assign unused_ctl = ^{timeout, perf_wait, cache_ctl_i.ic_en, cache_ctl_i.ic_inval_all,
                        cache_ctl_i.ic_inval_line, cache_ctl_i.ic_inval_addr, inj_i.itcm_arm,
                        inj_i.dtcm_arm, inj_i.ic_tag_arm, inj_i.axi_i_timeout,
                        inj_i.axi_d_timeout};

`ifdef IB_DCACHE_TRACE
  // Debug trace of the cache's actions (simulation only, with +define+IB_DCACHE_TRACE).
  always_ff @(posedge clk_i) begin
    if (rd_valid_i && rd_gnt_o) $display("[%0t] DC rd gnt %h", $time, rd_req_i.addr);
    if (rd_rsp_valid_o)
      $display(
          "[%0t] DC rd rsp %h err %b uncorr %b",
          $time,
          rd_rsp_o.rdata,
          rd_rsp_o.err,
          rd_rsp_o.uncorr
      );
    if (st_valid_i && st_gnt_o)
      $display(
          "[%0t] DC st gnt %h be %h data %h", $time, st_req_i.addr, st_req_i.be, st_req_i.wdata
      );
    if (dcs_valid_i && dcs_gnt_o)
      $display("[%0t] DC seq gnt op %0d addr %h", $time, dcs_req_i.op, dcs_req_i.addr);
    if (dcs_done_o) $display("[%0t] DC seq done %h", $time, dcs_rsp_o);
    for (int i = 0; i < Mshrs; i++) begin
      if (ms_alloc[i])
        $display(
            "[%0t] DC ms%0d alloc line %h way %0d", $time, i, {ms_alloc_line, 5'b0}, ms_alloc_way
        );
      if (ms_store[i])
        $display(
            "[%0t] DC ms%0d store row %0d be %h data %h",
            $time,
            i,
            ms_store_row,
            ms_store_be,
            ms_store_data
        );
      if (fill_done[i]) $display("[%0t] DC ms%0d fill done err %b", $time, i, ms_fill_err[i]);
    end
    if (data_we != '0)
      $display(
          "[%0t] DC data we %b idx %h row %0d wd %h",
          $time,
          data_we,
          data_windex,
          data_wrow,
          data_wdata
      );
    if (eng_tag_we != '0)
      $display("[%0t] DC tag we %b idx %h %h", $time, eng_tag_we, eng_tag_windex, eng_tag_wdata);
    if (a_en)
      $display(
          "[%0t] DC A idx %h way %0d v %b/%b d %b/%b",
          $time,
          a_index,
          a_way,
          a_valid_we,
          a_valid,
          a_dirty_we,
          a_dirty
      );
    if (b_en)
      $display(
          "[%0t] DC B idx %h way %0d v %b/%b d %b/%b",
          $time,
          b_index,
          b_way,
          b_valid_we,
          b_valid,
          b_dirty_we,
          b_dirty
      );
    if (wb_load) $display("[%0t] DC wbb load %h way %0d", $time, {wb_load_line, 5'b0}, wb_load_way);
    if (evict_valid_o) $display("[%0t] DC evict %h", $time, evict_addr_o);
    if (u_ctrl.l1_store)
      $display(
          "[%0t] DC L1 st %h rep %b behind %b wait %b wr %b hit %b",
          $time,
          u_ctrl.l1_addr_q,
          u_ctrl.l1_st_rep_q,
          u_ctrl.l1_store_behind,
          u_ctrl.sr_to_wait,
          u_ctrl.wr_hit,
          u_ctrl.u_lookup.hit
      );
    if (u_ctrl.l1_read)
      $display(
          "[%0t] DC L1 rd %h rep %b behind %b wait %b ms %b hit %b",
          $time,
          u_ctrl.l1_addr_q,
          u_ctrl.l1_replay_q,
          u_ctrl.l1_read_behind,
          u_ctrl.ld_to_wait,
          u_ctrl.ld_to_ms,
          u_ctrl.u_lookup.hit
      );
    if (walk_start) $display("[%0t] DC walk start op %0d", $time, walk_start_op);
  end
`endif

endmodule : ib_dcache
