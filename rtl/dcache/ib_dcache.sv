// ib_dcache: D-cache of Ibadan-CPU: the lookup pipeline, the maintenance engine and the arrays.
// Function: write-back, write-allocate, set-associative cache of 32-byte lines (SECDED data,
//   parity tags, pseudo-LRU), behind the LSU's read port (loads, LR), drain port (committed
//   stores) and sequenced port (AMO, SC, cache-block operations, FENCE.I clean); whole-cache
//   clean, invalidate and flush walks from the cache control and their completion (dc_busy
//   until the walk's write-backs have their B); the FENCE flag of posted stores; the cache's
//   error events. Instances: ib_dcache_ctrl (lookup stages: ib_dcache_l0, ib_dcache_lookup,
//   ib_dcache_ldq, ib_dcache_held), ib_dcache_eng (engine, walk), ib_dcache_inject,
//   ib_dcache_arrays. The MSHRs, the write-back buffer with its snoop line, the uncached path,
//   the snoop port and the coherent memory side are its neighbours in ib_dcache_l1, connected
//   through the ports below.
// Latency: read hit answered the cycle after the grant; miss from the fill buffer two cycles
//   after the critical beat's R handshake; see the specification chapter for every path.
// Handshakes: LSU ports valid/gnt (read answers in order); MSHR, write-back buffer and
//   uncached-path signals as those modules take them.
module ib_dcache
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         tcm_req_t = ib_pkg::ib_tcm_req_t,
    parameter  type         mem_rsp_t = ib_pkg::ib_mem_rsp_t,
    localparam int unsigned Ways      = Cfg.DcacheWays,
    localparam int unsigned Mshrs     = Cfg.DcacheMshrs,
    localparam int unsigned NB        = dc_wb_slots(Cfg),      // write-back lines, snoop line
    localparam int unsigned NbW       = $clog2(NB),
    localparam int unsigned IndexW    = dc_index_w(Cfg),
    localparam int unsigned TagW      = dc_tag_w(Cfg),
    localparam int unsigned TagEW     = TagW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Cache control
    input ib_cache_ctl_t cache_ctl_i,
    input ib_pma_t pma_i,  // memory attribute regions (non-cacheable AXI memory)
    output logic dc_busy_o,
    output logic core_idle_o,  // no core request or answer outstanding
    output logic wr_idle_o,  // every drained store performed (registered)
    // Read port (loads and LR to AXI memory)
    input logic rd_valid_i,
    input logic rd_spec_i,  // the read without the EX advance: arrays read ahead on it
    input logic [IndexW+DcRowW-1:0] rd_row_addr_i,  // its set index and row (early)
    input tcm_req_t rd_req_i,
    output logic rd_gnt_o,
    output logic rd_rsp_valid_o,
    output mem_rsp_t rd_rsp_o,
    input logic rd_deny_i,  // the read in lookup is PMP-denied
    input logic rd_live_i,  // the next read answered has a live uop
    input logic rd_oldest_i,  // ... which is the oldest (uncached read)
    // Drain port (committed stores to AXI memory)
    input logic st_valid_i,
    input tcm_req_t st_req_i,
    output logic st_gnt_o,
    // Sequenced port
    input logic dcs_valid_i,
    input dcs_req_t dcs_req_i,
    output logic dcs_gnt_o,
    output logic dcs_done_o,
    output dcs_rsp_t dcs_rsp_o,
    // Lines leaving the cache
    output logic evict_valid_o,
    output logic [31:0] evict_addr_o,
    output logic evict_set_o,  // only the set is known (tag parity error)
    // AXI device accesses from the device bridge
    input logic dev_valid_i,
    // MSHRs (in ib_dside): allocation, store merge, fill buffer, fill write
    output logic [Mshrs-1:0] ms_alloc_o,
    output logic [DcLineW-1:0] ms_alloc_line_o,
    output logic [1:0] ms_alloc_way_o,
    output logic [2:0] ms_alloc_word_o,
    output logic ms_alloc_user_o,
    output ib_coh_pkg::coh_req_op_e ms_alloc_op_o,  // ReadShared, ReadUnique, CleanUnique
    output logic [Mshrs-1:0] ms_store_o,
    output logic [DcRowW-1:0] ms_store_row_o,
    output logic [7:0] ms_store_be_o,
    output logic [63:0] ms_store_data_o,
    output logic [2:0] ms_fb_word_o,
    output logic [DcRowW-1:0] fill_row_o,
    output logic [Mshrs-1:0] fill_done_o,
    input logic [Mshrs-1:0] ms_active_i,
    input logic [Mshrs-1:0][DcLineW-1:0] ms_line_i,
    input logic [Mshrs-1:0][1:0] ms_way_i,
    input logic [Mshrs-1:0] ms_fb_valid_i,
    input logic [Mshrs-1:0][31:0] ms_fb_data_i,
    input logic [Mshrs-1:0] ms_fb_err_i,
    input logic [Mshrs-1:0] ms_fill_req_i,
    input logic [Mshrs-1:0] ms_fill_err_i,
    input logic [Mshrs-1:0][63:0] ms_fill_data_i,
    input logic [Mshrs-1:0] ms_has_store_i,
    input logic [Mshrs-1:0] ms_upg_i,  // the MSHR's request is an upgrade
    input logic [Mshrs-1:0] ms_merge_ok_i,  // a store may merge into its fill
    input logic [Mshrs-1:0] ms_fb_line_i,  // its buffer holds the line (an upgrade's stores)
    output logic [Mshrs-1:0] ms_snp_take_o,  // a to-Invalid snoop takes the MSHR's line
    input logic [Mshrs-1:0] ms_fill_upg_i,  // the upgrade was granted without data
    input logic [Mshrs-1:0] ms_fill_shared_i,  // the fill is granted Shared
    input logic [Mshrs-1:0] ms_fill_lost_i,  // the upgrade lost its line (answered by data)
    output logic [Mshrs-1:0] ms_st_wait_o,  // a drained store waits for MSHR i's upgrade
    // Write-back buffer (in ib_dside): load, row copy, status and copy errors
    output logic wb_load_o,
    output logic [DcLineW-1:0] wb_load_line_o,
    output logic [IndexW-1:0] wb_load_index_o,
    output logic [1:0] wb_load_way_o,
    output logic wb_load_snp_o,  // the load is the snoop line's
    output logic wb_load_ev_o,  // the load is the evict line's (an Evict)
    output logic wb_row_valid_o,
    output logic [DcRowW-1:0] wb_row_o,
    output logic [1:0][DcCodeW-1:0] wb_row_code_o,
    input logic wb_copy_i,
    input logic [IndexW-1:0] wb_copy_index_i,
    input logic [1:0] wb_copy_way_i,
    input logic [DcLineW-1:0] wb_copy_line_i,  // line being copied
    input logic [NB-1:0] wb_busy_i,  // per buffer line (write-back lines, snoop line)
    input logic wb_full_i,  // no write-back line can be loaded
    input logic sl_free_i,  // the snoop line can be loaded
    input logic el_free_i,  // the evict line can be loaded
    input logic [NB-1:0][DcLineW-1:0] wb_line_i,
    input logic [NB-1:0][IndexW-1:0] wb_index_i,  // set and way each line was copied from
    input logic [NB-1:0][1:0] wb_way_i,
    input logic [1:0] wb_ecc_single_i,
    input logic [1:0] wb_ecc_double_i,
    input logic [1:0][6:0] wb_syndrome_i,
    // Snoop lookup (ib_dcache_snoop) and its decision in L1
    input logic snp_req_i,
    input logic [DcLineW-1:0] snp_line_i,
    input logic snp_keep_i,  // to Shared (stable while its lookup runs)
    output logic snp_gnt_o,
    output logic snp_res_valid_o,
    output dc_snp_res_e snp_res_o,
    output logic [NbW-1:0] snp_buf_o,
    // Uncached path (in ib_dside): uncached read and store of the lookup stage
    output logic uc_rd_o,
    output logic uc_wr_o,
    output logic [31:0] uc_addr_o,
    output logic [7:0] uc_be_o,
    output logic [63:0] uc_data_o,
    output logic uc_user_o,
    input logic uc_idle_i,
    input logic uc_wr_owed_i,
    input logic uc_rd_done_i,
    input logic [31:0] uc_rd_data_i,
    input logic uc_rd_err_i,
    // Error events, one port per detector: D-cache (ESRC_DCACHE: lookup, write-back copy half 0
    // and 1) and data master (ESRC_AXI_D: MSHR 0, MSHR 1, uncached path, write-back); widths
    // IbErrDcDets and IbErrAxiDDets (checked)
    output logic [2:0] err_valid_o,
    output ib_err_event_t [2:0] err_o,
    // Performance event: a miss allocated an MSHR
    output logic perf_miss_o,
    // Error injection (fault collector): dc_arm flips flip_mask over the next data word written,
    // dc_tag_arm forces a parity error on the next tag written; one-cycle done pulses
    input ib_inject_t inj_i,
    output logic inj_done_o,
    output logic inj_tag_done_o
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


  // ---------------------------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------------------------
  logic                                         l0_tag_rd;
  logic                                         l0_data_rd;
  logic                                         l0_core_rd;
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
  logic [   Ways-1:0]                           st_unique;
  logic [   Ways-1:0]                           st_dirty;
  logic [        1:0]                           plru_victim;
  logic                                         any_dirty;
  logic                                         a_en;
  logic [ IndexW-1:0]                           a_index;
  logic [        1:0]                           a_way;
  logic                                         a_valid_we;
  logic                                         a_valid;
  logic                                         a_unique_we;
  logic                                         a_unique;
  logic                                         a_dirty_we;
  logic                                         a_dirty;
  logic                                         a_touch;
  logic                                         b_en;
  logic [ IndexW-1:0]                           b_index;
  logic [        1:0]                           b_way;
  logic                                         b_valid_we;
  logic                                         b_valid;
  logic                                         b_unique_we;
  logic                                         b_unique;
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

  // Per set: a way dirty, a way valid (for the walk's search in the engine).
  logic [dc_sets(Cfg)-1:0] set_dirty;
  logic [dc_sets(Cfg)-1:0] set_valid;

  ib_dcache_arrays #(
      .Cfg(Cfg)
  ) u_arrays (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tag_rd_i     (l0_tag_rd),
      .data_rd_i    (l0_data_rd),
      .core_rd_i    (l0_core_rd),
      .core_addr_i  (rd_row_addr_i),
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
      .unique_o     (st_unique),
      .dirty_o      (st_dirty),
      .plru_victim_o(plru_victim),
      .any_dirty_o  (any_dirty),
      .set_dirty_o  (set_dirty),
      .set_valid_o  (set_valid),
      .a_en_i       (a_en),
      .a_index_i    (a_index),
      .a_way_i      (a_way),
      .a_valid_we_i (a_valid_we),
      .a_valid_i    (a_valid),
      .a_unique_we_i(a_unique_we),
      .a_unique_i   (a_unique),
      .a_dirty_we_i (a_dirty_we),
      .a_dirty_i    (a_dirty),
      .a_touch_i    (a_touch),
      .b_en_i       (b_en),
      .b_index_i    (b_index),
      .b_way_i      (b_way),
      .b_valid_we_i (b_valid_we),
      .b_valid_i    (b_valid),
      .b_unique_we_i(b_unique_we),
      .b_unique_i   (b_unique),
      .b_dirty_we_i (b_dirty_we),
      .b_dirty_i    (b_dirty),
      .b_touch_i    (b_touch)
  );

  // ---------------------------------------------------------------------------------------------
  // Nets between the lookup stages, the engine, the MSHRs and the buffers
  // ---------------------------------------------------------------------------------------------
  logic                       eng_busy;
  logic                       eng_copy;
  logic          [IndexW-1:0] eng_copy_index;
  logic          [DcRowW-1:0] eng_copy_row;
  logic          [       1:0] eng_copy_way;
  logic                       l1_writes;
  logic                       amo;
  logic          [      31:0] amo_old;
  logic          [      31:0] amo_src;
  ib_amo_op_e                 amo_op;
  logic          [IndexW-1:0] amo_index;
  logic          [DcRowW-1:0] amo_row;
  logic                       amo_half;
  logic          [       1:0] amo_way;
  logic                       scrub;
  logic          [IndexW-1:0] scrub_index;
  logic          [DcRowW-1:0] scrub_row;
  logic                       scrub_half;
  logic          [       1:0] scrub_way;
  logic          [      31:0] scrub_word;
  logic                       scrub_take;
  logic                       scrub_cancel;
  logic                       walk_active;
  logic                       walk_step;
  logic          [IndexW-1:0] walk_set;
  logic          [       1:0] walk_way;
  dc_walk_op_e                walk_op;
  logic                       walk_go;
  logic                       walk_done;
  logic                       walk_start_seq;
  logic                       walk_start;
  dc_walk_op_e                walk_start_op;
  logic                       l1_ev_valid;
  ib_err_event_t              l1_ev;
  logic                       perf_wait;
  logic                       ctrl_stores_held;
  logic                       ctrl_core_idle;

  // Whole-cache operations from the cache control, and the FENCE.I clean of the sequenced port.
  logic                       ctl_walk;
  dc_walk_op_e                ctl_walk_op;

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

  // A walk is complete when the write-backs it made have their B responses, so that software
  // polling dc_busy (then, say, starting a DMA read of the buffer) finds the data in memory:
  // walk_wb_q has a bit per write-back line, set while the walk runs and held while that line
  // is busy. A line holds a dirty line of the walk (a dirty step waits for a free line) or a
  // victim loaded before the walk; a line loaded after the walk's end finds its line idle for
  // a cycle first, which clears its bit, so it does not extend the operation.
  logic [NB-1:0] walk_wb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) walk_wb_q <= '0;
    else walk_wb_q <= {NB{walk_active}} | (walk_wb_q & wb_busy_i);
  end

  assign walk_start    = walk_req_go || walk_start_seq;
  assign walk_start_op = walk_req_go ? walk_req_op_q : WALK_CLEAN;
  assign dc_busy_o     = walk_active || walk_req_q || (walk_wb_q != '0);
  assign core_idle_o   = ctrl_core_idle && !stores_held && !dc_busy_o;

  // FENCE (and the start of an AMO, SC, cache-block operation or FENCE.I clean) waits until
  // every store drained to the cache is performed: a store granted on the drain port is in L1
  // the next cycle, then waits for its replay (stores held), is written to a unique line, joins
  // an MSHR's overlay (a store miss, or a store merged into the refill of a load miss: held
  // until the refill, and the upgrade of a line granted Shared, has written the line unique;
  // the MSHR is active with has_store from the cycle after the merge or allocation) or, if
  // uncached, is owed its B by the uncached path until the cycle after B. The flag is
  // registered (the LSU's ME completion reads it) and covers each step, so it is low from the
  // cycle after a drain grant (the store buffer empties that cycle at the earliest) to the
  // second cycle after the store's line is written or its B arrived. An MSHR whose line was
  // granted Modified by a load miss counts as holding a store too (conservative).
  logic wr_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wr_idle_q <= 1'b1;
    else wr_idle_q <= !(st_valid_i && st_gnt_o) && !stores_held && !uc_wr_owed_i;
  end

  assign wr_idle_o = wr_idle_q;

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
      .pma_i           (pma_i),
      .rd_valid_i      (rd_valid_i),
      .rd_spec_i       (rd_spec_i),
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
      .l0_core_rd_o    (l0_core_rd),
      .l0_index_o      (l0_index),
      .l0_row_o        (l0_row),
      .tag_i           (tag_rdata),
      .data_i          (data_rdata),
      .valid_i         (st_valid),
      .unique_i        (st_unique),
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
      .a_unique_we_o   (a_unique_we),
      .a_unique_o      (a_unique),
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
      .fill_done_i     (fill_done_o),
      .ms_alloc_o      (ms_alloc_o),
      .ms_line_o       (ms_alloc_line_o),
      .ms_way_o        (ms_alloc_way_o),
      .ms_word_o       (ms_alloc_word_o),
      .ms_user_o       (ms_alloc_user_o),
      .ms_op_o         (ms_alloc_op_o),
      .ms_store_o      (ms_store_o),
      .ms_store_row_o  (ms_store_row_o),
      .ms_store_be_o   (ms_store_be_o),
      .ms_store_data_o (ms_store_data_o),
      .ms_active_i     (ms_active_i),
      .ms_line_i       (ms_line_i),
      .ms_way_i        (ms_way_i),
      .ms_upg_i        (ms_upg_i),
      .ms_merge_ok_i   (ms_merge_ok_i),
      .ms_fb_line_i    (ms_fb_line_i),
      .ms_snp_take_o   (ms_snp_take_o),
      .ms_fb_word_o    (ms_fb_word_o),
      .ms_fb_valid_i   (ms_fb_valid_i),
      .ms_fb_data_i    (ms_fb_data_i),
      .ms_fb_err_i     (ms_fb_err_i),
      .ms_fill_err_i   (ms_fill_err_i),
      .ms_fill_lost_i  (ms_fill_lost_i),
      .ms_st_wait_o    (ms_st_wait_o),
      .wb_load_o       (wb_load_o),
      .wb_load_line_o  (wb_load_line_o),
      .wb_load_index_o (wb_load_index_o),
      .wb_load_way_o   (wb_load_way_o),
      .wb_load_snp_o   (wb_load_snp_o),
      .wb_load_ev_o    (wb_load_ev_o),
      .wb_row_valid_o  (wb_row_valid_o),
      .wb_row_o        (wb_row_o),
      .wb_row_code_o   (wb_row_code_o),
      .wb_busy_i       (wb_busy_i),
      .wb_full_i       (wb_full_i),
      .sl_free_i       (sl_free_i),
      .el_free_i       (el_free_i),
      .wb_line_i       (wb_line_i),
      .wb_index_i      (wb_index_i),
      .wb_way_i        (wb_way_i),
      .snp_req_i       (snp_req_i),
      .snp_line_i      (snp_line_i),
      .snp_keep_i      (snp_keep_i),
      .snp_gnt_o       (snp_gnt_o),
      .snp_res_valid_o (snp_res_valid_o),
      .snp_res_o       (snp_res_o),
      .snp_buf_o       (snp_buf_o),
      .uc_idle_i       (uc_idle_i),
      .dev_valid_i     (dev_valid_i),
      .uc_rd_o         (uc_rd_o),
      .uc_wr_o         (uc_wr_o),
      .uc_addr_o       (uc_addr_o),
      .uc_be_o         (uc_be_o),
      .uc_data_o       (uc_data_o),
      .uc_user_o       (uc_user_o),
      .uc_rd_done_i    (uc_rd_done_i),
      .uc_rd_data_i    (uc_rd_data_i),
      .uc_rd_err_i     (uc_rd_err_i),
      .ev_valid_o      (l1_ev_valid),
      .ev_o            (l1_ev),
      .perf_miss_o     (perf_miss_o),
      .perf_wait_o     (perf_wait),
      .stores_held_o   (ctrl_stores_held),
      .core_idle_o     (ctrl_core_idle)
  );

  assign stores_held = ctrl_stores_held || ((ms_active_i & ms_has_store_i) != '0);

  // ---------------------------------------------------------------------------------------------
  // Maintenance engine
  // ---------------------------------------------------------------------------------------------
  ib_dcache_eng #(
      .Cfg(Cfg)
  ) u_eng (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .l1_writes_i     (l1_writes),
      .busy_o          (eng_busy),
      .amo_i           (amo),
      .amo_old_i       (amo_old),
      .amo_src_i       (amo_src),
      .amo_op_i        (amo_op),
      .amo_index_i     (amo_index),
      .amo_row_i       (amo_row),
      .amo_half_i      (amo_half),
      .amo_way_i       (amo_way),
      .scrub_i         (scrub),
      .scrub_index_i   (scrub_index),
      .scrub_row_i     (scrub_row),
      .scrub_half_i    (scrub_half),
      .scrub_way_i     (scrub_way),
      .scrub_word_i    (scrub_word),
      .scrub_take_o    (scrub_take),
      .scrub_cancel_o  (scrub_cancel),
      .wb_copy_i       (wb_copy_i),
      .wb_copy_index_i (wb_copy_index_i),
      .wb_copy_way_i   (wb_copy_way_i),
      .copy_o          (eng_copy),
      .copy_index_o    (eng_copy_index),
      .copy_row_o      (eng_copy_row),
      .copy_way_o      (eng_copy_way),
      .ms_fill_req_i   (ms_fill_req_i),
      .ms_fill_err_i   (ms_fill_err_i),
      .ms_has_store_i  (ms_has_store_i),
      .ms_fill_upg_i   (ms_fill_upg_i),
      .ms_fill_shared_i(ms_fill_shared_i),
      .ms_line_i       (ms_line_i),
      .ms_way_i        (ms_way_i),
      .ms_fill_data_i  (ms_fill_data_i),
      .fill_row_o      (fill_row_o),
      .fill_done_o     (fill_done_o),
      .tag_we_o        (eng_tag_we),
      .tag_windex_o    (eng_tag_windex),
      .tag_wdata_o     (eng_tag_wdata),
      .data_we_o       (eng_data_we),
      .data_windex_o   (eng_data_windex),
      .data_wrow_o     (eng_data_wrow),
      .data_wdata_o    (eng_data_wdata),
      .b_en_o          (b_en),
      .b_index_o       (b_index),
      .b_way_o         (b_way),
      .b_valid_we_o    (b_valid_we),
      .b_valid_o       (b_valid),
      .b_unique_we_o   (b_unique_we),
      .b_unique_o      (b_unique),
      .b_dirty_we_o    (b_dirty_we),
      .b_dirty_o       (b_dirty),
      .b_touch_o       (b_touch),
      .walk_start_i    (walk_start),
      .walk_op_i       (walk_start_op),
      .walk_go_i       (walk_go),
      .walk_done_i     (walk_done),
      .set_dirty_i     (set_dirty),
      .set_valid_i     (set_valid),
      .walk_active_o   (walk_active),
      .walk_step_o     (walk_step),
      .walk_set_o      (walk_set),
      .walk_way_o      (walk_way),
      .walk_op_o       (walk_op)
  );

  // ---------------------------------------------------------------------------------------------
  // AXI data master and its requesters
  // ---------------------------------------------------------------------------------------------




  // ---------------------------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------------------------
  // D-cache: the lookup stage's event on port 0, each half of the write-back buffer's row copy
  // on ports 1 and 2 (word address of the half).
  if (IbErrDcDets != 3) begin : g_det_err
    $error("ib_dcache: event ports: 3 D-cache detectors");
  end


  always_comb begin
    err_valid_o[0] = l1_ev_valid;
    err_o[0]       = l1_ev;
    for (int unsigned h = 0; h < 2; h++) begin
      err_valid_o[1+h]     = wb_ecc_single_i[h] || wb_ecc_double_i[h];
      err_o[1+h]           = '0;
      err_o[1+h].src       = ESRC_DCACHE;
      err_o[1+h].kind      = wb_ecc_double_i[h] ? EKIND_ECC_DOUBLE : EKIND_ECC_SINGLE;
      err_o[1+h].cls       = wb_ecc_double_i[h] ? ECLS_FATAL : ECLS_CORRECTED;
      err_o[1+h].requester = EREQ_SCRUB;
      err_o[1+h].addr      = {wb_copy_line_i, wb_row_o, 1'(h), 2'b00};
      err_o[1+h].syndrome  = wb_syndrome_i[h];
    end
  end

  // The I-cache fields of the cache control and the injection arms of other targets belong to
  // other units.
  logic unused_ctl;
  assign unused_ctl = ^{perf_wait, cache_ctl_i.ic_en, cache_ctl_i.ic_inval_all,
                        cache_ctl_i.ic_inval_line, cache_ctl_i.ic_inval_addr, inj_i.itcm_arm,
                        inj_i.dtcm_arm, inj_i.ic_tag_arm, inj_i.axi_i_timeout,
                        inj_i.axi_d_timeout};


  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The read's early set and row are its address's: a taken read has read its own set.
  a_rd_row_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i |-> (rd_row_addr_i == rd_req_i.addr[DcOffW+IndexW-1:DcRowLsb]));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache
