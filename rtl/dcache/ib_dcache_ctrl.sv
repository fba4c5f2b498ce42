// ib_dcache_ctrl: lookup pipeline control of the D-cache.
// Function: stage L0 (ib_dcache_l0) arbitrates one lookup per cycle (engine > snoop > replays >
//   read port > walk step > sequenced port > drain), reads the arrays and holds the lookup in
//   the L1 registers for stage L1 (ib_dcache_lookup: tag compare, decode, way select and the
//   action). This module connects L1's cacheability (ib_dcache_cacheable), the pending read
//   (ib_dcache_ldq: and one read behind it, the read answer) and ib_dcache_held (the sequenced
//   port's registered answer and its hold, the waiting stores, the AMO word, the scrub word).
// Latency: read hit answered in L1 (the cycle after the grant); a read bound to an MSHR the
//   cycle after its word's beat reached the MSHR; store hit written at the end of L1; a
//   sequenced operation answered (done or "again") the cycle after its L1 (an AMO hit the
//   cycle after its write), the FENCE.I clean the cycle after its grant.
// Handshakes: read, drain and sequenced ports valid/gnt (grants from registered state and the
//   higher-priority requests); read answers in order; engine and MSHR signals as ib_dcache.
module ib_dcache_ctrl
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault,
    parameter type tcm_req_t = ib_pkg::ib_tcm_req_t,
    parameter type mem_rsp_t = ib_pkg::ib_mem_rsp_t,
    localparam int unsigned Ways = Cfg.DcacheWays,
    localparam int unsigned Mshrs = Cfg.DcacheMshrs,
    localparam int unsigned NB = dc_wb_slots(Cfg),  // write-back lines, snoop line
    localparam int unsigned NbW = $clog2(NB),
    localparam int unsigned IndexW = dc_index_w(Cfg),
    localparam int unsigned TagW = dc_tag_w(Cfg),
    localparam int unsigned TagEW = TagW + 1,
    localparam int unsigned MsW = (Mshrs > 1) ? $clog2(Mshrs) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dc_en_i,
    input ib_pma_t pma_i,  // memory attribute regions: non-cacheable AXI memory
    // Read port (loads, LR)
    input logic rd_valid_i,
    input logic rd_spec_i,  // the read without the EX advance: arrays read ahead on it
    input tcm_req_t rd_req_i,
    output logic rd_gnt_o,
    output logic rd_rsp_valid_o,
    output mem_rsp_t rd_rsp_o,
    input logic rd_deny_i,  // the read in L1 is PMP-denied (LSU, ME)
    input logic rd_live_i,  // the next read answered belongs to the live uop in ME
    input logic rd_oldest_i,  // and that uop is the oldest
    // Drain port (committed stores)
    input logic st_valid_i,
    input tcm_req_t st_req_i,
    output logic st_gnt_o,
    // Sequenced port
    input logic dcs_valid_i,
    input dcs_req_t dcs_req_i,
    output logic dcs_gnt_o,
    output logic dcs_done_o,
    output dcs_rsp_t dcs_rsp_o,
    // Lines leaving the cache (reservation)
    output logic evict_valid_o,
    output logic [31:0] evict_addr_o,
    output logic evict_set_o,  // only the set of evict_addr_o is known (tag parity error)
    // L0 to the arrays (reads) and L1 inputs
    output logic l0_tag_rd_o,
    output logic l0_data_rd_o,
    output logic l0_core_rd_o,  // the core read's set and row (ib_dcache rd_row_addr_i) selected
    output logic [IndexW-1:0] l0_index_o,
    output logic [DcRowW-1:0] l0_row_o,
    input logic [Ways-1:0][TagEW-1:0] tag_i,
    input logic [Ways-1:0][1:0][DcCodeW-1:0] data_i,
    input logic [Ways-1:0] valid_i,
    input logic [Ways-1:0] unique_i,
    input logic [Ways-1:0] dirty_i,
    input logic [1:0] plru_victim_i,
    input logic any_dirty_i,
    // L1 writes of stores and SC
    output logic [Ways-1:0][1:0] st_we_o,
    output logic [IndexW-1:0] st_windex_o,
    output logic [DcRowW-1:0] st_wrow_o,
    output logic [DcCodeW-1:0] st_wcode_o,
    // State update port A
    output logic a_en_o,
    output logic [IndexW-1:0] a_index_o,
    output logic [1:0] a_way_o,
    output logic a_valid_we_o,
    output logic a_valid_o,
    output logic a_unique_we_o,
    output logic a_unique_o,
    output logic a_dirty_we_o,
    output logic a_dirty_o,
    output logic a_touch_o,
    // Engine
    input logic eng_busy_i,  // the engine owns L0
    input logic eng_copy_i,  // L0 copy read this cycle
    input logic [IndexW-1:0] eng_copy_index_i,
    input logic [DcRowW-1:0] eng_copy_row_i,
    input logic [1:0] eng_copy_way_i,
    output logic l1_writes_o,  // L1 may write a data RAM
    output logic amo_o,  // AMO result to write
    output logic [31:0] amo_old_o,
    output logic [31:0] amo_src_o,
    output ib_amo_op_e amo_op_o,
    output logic [IndexW-1:0] amo_index_o,
    output logic [DcRowW-1:0] amo_row_o,
    output logic amo_half_o,
    output logic [1:0] amo_way_o,
    output logic scrub_o,  // corrected word to write
    output logic [IndexW-1:0] scrub_index_o,
    output logic [DcRowW-1:0] scrub_row_o,
    output logic scrub_half_o,
    output logic [1:0] scrub_way_o,
    output logic [31:0] scrub_word_o,
    input logic scrub_take_i,
    input logic scrub_cancel_i,  // a data write since
    input logic walk_active_i,
    input logic walk_step_i,  // engine wants a walk step
    input logic [IndexW-1:0] walk_set_i,
    input logic [1:0] walk_way_i,
    input dc_walk_op_e walk_op_i,
    output logic walk_go_o,  // step issued in L0
    output logic walk_done_o,  // step finished in L1
    output logic walk_start_o,  // FENCE.I clean
    input logic [Mshrs-1:0] fill_done_i,  // engine freed MSHR i
    // MSHRs
    output logic [Mshrs-1:0] ms_alloc_o,
    output logic [DcLineW-1:0] ms_line_o,
    output logic [1:0] ms_way_o,
    output logic [2:0] ms_word_o,
    output logic ms_user_o,
    output ib_coh_pkg::coh_req_op_e ms_op_o,
    output logic [Mshrs-1:0] ms_store_o,
    output logic [DcRowW-1:0] ms_store_row_o,
    output logic [7:0] ms_store_be_o,
    output logic [63:0] ms_store_data_o,
    input logic [Mshrs-1:0] ms_active_i,
    input logic [Mshrs-1:0][DcLineW-1:0] ms_line_i,
    input logic [Mshrs-1:0][1:0] ms_way_i,
    input logic [Mshrs-1:0] ms_upg_i,  // the MSHR's request is an upgrade
    input logic [Mshrs-1:0] ms_merge_ok_i,  // a store may merge into its fill
    input logic [Mshrs-1:0] ms_fb_line_i,  // its buffer holds the line (an upgrade's stores)
    output logic [Mshrs-1:0] ms_snp_take_o,  // a to-Invalid snoop takes the MSHR's line
    output logic [2:0] ms_fb_word_o,  // word of the pending read in its line
    input logic [Mshrs-1:0] ms_fb_valid_i,
    input logic [Mshrs-1:0][31:0] ms_fb_data_i,
    input logic [Mshrs-1:0] ms_fb_err_i,
    input logic [Mshrs-1:0] ms_fill_err_i,
    input logic [Mshrs-1:0] ms_fill_lost_i,  // an upgrade lost its line (answered by data)
    output logic [Mshrs-1:0] ms_st_wait_o,  // the waiting store waits for MSHR i's upgrade
    // Write-back buffer
    output logic wb_load_o,
    output logic [DcLineW-1:0] wb_load_line_o,
    output logic [IndexW-1:0] wb_load_index_o,
    output logic [1:0] wb_load_way_o,
    output logic wb_row_valid_o,
    output logic [DcRowW-1:0] wb_row_o,
    output logic [1:0][DcCodeW-1:0] wb_row_code_o,
    output logic wb_load_snp_o,  // the load is the snoop line's
    output logic wb_load_ev_o,  // the load is the evict line's (an Evict)
    input logic [NB-1:0] wb_busy_i,  // per buffer line (write-back lines, snoop line)
    input logic wb_full_i,  // no write-back line can be loaded
    input logic sl_free_i,  // the snoop line can be loaded
    input logic el_free_i,  // the evict line can be loaded
    input logic [NB-1:0][DcLineW-1:0] wb_line_i,
    input logic [NB-1:0][IndexW-1:0] wb_index_i,
    input logic [NB-1:0][1:0] wb_way_i,
    // Snoop lookup (ib_dcache_snoop) and its decision in L1
    input logic snp_req_i,
    input logic [DcLineW-1:0] snp_line_i,
    input logic snp_keep_i,  // to Shared (stable while its lookup runs)
    output logic snp_gnt_o,
    output logic snp_res_valid_o,
    output dc_snp_res_e snp_res_o,
    output logic [NbW-1:0] snp_buf_o,
    // Uncached path
    input logic uc_idle_i,
    input logic dev_valid_i,
    output logic uc_rd_o,
    output logic uc_wr_o,
    output logic [31:0] uc_addr_o,
    output logic [7:0] uc_be_o,
    output logic [63:0] uc_data_o,
    output logic uc_user_o,
    input logic uc_rd_done_i,
    input logic [31:0] uc_rd_data_i,
    input logic uc_rd_err_i,
    // Error event of the lookup stage and performance events
    output logic ev_valid_o,
    output ib_err_event_t ev_o,
    output logic perf_miss_o,
    output logic perf_wait_o,
    output logic stores_held_o,  // a drained store waits in the cache
    output logic core_idle_o  // no read, sequenced operation or store of the core in the lookup
);

  // ---------------------------------------------------------------------------------------------
  // Stage L0 and the L1 registers (ib_dcache_l0)
  // ---------------------------------------------------------------------------------------------
  // L1: the lookup of the previous cycle.
  logic                      l1_valid_q;
  dc_lk_kind_e               l1_kind_q;
  logic                      l1_replay_q;  // the read in L1 is the pending read's replay
  logic                      l1_st_rep_q;  // the store in L1 is the waiting store's replay
  logic        [       31:0] l1_addr_q;
  logic        [        7:0] l1_be_q;
  logic        [       63:0] l1_wdata_q;
  logic                      l1_user_q;
  logic                      l1_lock_q;  // the read in L1 is an LR
  dcs_req_t                  l1_seq_q;
  logic        [        1:0] l1_way_q;  // copy and walk: the way
  logic                      l1_writes;
  // Pending read (granted, not answered): waiting for a replay, an MSHR or the uncached path.
  // A second read granted while the first one was in L1 and then became pending: it waits in
  // ib_dcache_ldq and is looked up again after the first one's answer (answers in order).
  logic                      ld_pend_q;
  logic                      ld_wait_q;
  logic                      ld_ms_q;
  logic                      ld_uc_q;
  logic        [       31:0] ld_addr_q;
  logic                      ld_user_q;
  logic                      ld_lock_q;
  logic                      ld2_q;
  // Held requests (ib_dcache_held): the sequenced operation taken, its answer and hold, the
  // waiting stores, the AMO word and the scrub word.
  logic                      sq_pend_q;
  logic                      sq_hold_q;  // the sequenced port waits for the end of a hold
  logic                      sq_ferr_q;  // the held AMO's refill failed
  logic        [DcLineW-1:0] sq_ferr_line_q;
  dcs_req_t                  sq_req_q;
  logic                      done_q;
  logic                      sr_pend_q;
  logic                      sr1_q;
  logic        [       31:0] sr_addr_q;
  logic        [        7:0] sr_be_q;
  logic        [       63:0] sr_data_q;
  logic                      sr_user_q;
  logic                      amo_q;
  logic                      scrub_q;
  // L0 decisions
  logic                      ld_replay;
  logic                      sq_ok;
  logic                      dcs_take;
  logic                      dcs_all_take;

  ib_dcache_l0 #(
      .Cfg      (Cfg),
      .tcm_req_t(tcm_req_t)
  ) u_l0 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dc_en_i         (dc_en_i),
      .pma_i           (pma_i),
      .rd_valid_i      (rd_valid_i),
      .rd_spec_i       (rd_spec_i),
      .rd_req_i        (rd_req_i),
      .rd_gnt_o        (rd_gnt_o),
      .rd_live_i       (rd_live_i),
      .rd_oldest_i     (rd_oldest_i),
      .st_valid_i      (st_valid_i),
      .st_req_i        (st_req_i),
      .st_gnt_o        (st_gnt_o),
      .dcs_valid_i     (dcs_valid_i),
      .dcs_req_i       (dcs_req_i),
      .dcs_gnt_o       (dcs_gnt_o),
      .dcs_take_o      (dcs_take),
      .dcs_all_take_o  (dcs_all_take),
      .snp_req_i       (snp_req_i),
      .snp_line_i      (snp_line_i),
      .snp_gnt_o       (snp_gnt_o),
      .eng_busy_i      (eng_busy_i),
      .eng_copy_i      (eng_copy_i),
      .eng_copy_index_i(eng_copy_index_i),
      .eng_copy_row_i  (eng_copy_row_i),
      .eng_copy_way_i  (eng_copy_way_i),
      .walk_active_i   (walk_active_i),
      .walk_step_i     (walk_step_i),
      .walk_set_i      (walk_set_i),
      .walk_way_i      (walk_way_i),
      .any_dirty_i     (any_dirty_i),
      .walk_go_o       (walk_go_o),
      .walk_start_o    (walk_start_o),
      .ms_active_i     (ms_active_i),
      .ms_line_i       (ms_line_i),
      .wb_busy_i       (wb_busy_i),
      .wb_line_i       (wb_line_i),
      .wb_full_i       (wb_full_i),
      .uc_idle_i       (uc_idle_i),
      .ld_pend_i       (ld_pend_q),
      .ld_wait_i       (ld_wait_q),
      .ld_addr_i       (ld_addr_q),
      .ld_user_i       (ld_user_q),
      .ld_lock_i       (ld_lock_q),
      .ld2_i           (ld2_q),
      .ld_replay_o     (ld_replay),
      .sq_pend_i       (sq_pend_q),
      .sq_hold_i       (sq_hold_q),
      .sq_done_i       (done_q),
      .sq_line_i       (sq_req_q.addr[31:DcOffW]),
      .sq_ok_o         (sq_ok),
      .sr_pend_i       (sr_pend_q),
      .sr_addr_i       (sr_addr_q),
      .sr_be_i         (sr_be_q),
      .sr_data_i       (sr_data_q),
      .sr_user_i       (sr_user_q),
      .l0_tag_rd_o     (l0_tag_rd_o),
      .l0_data_rd_o    (l0_data_rd_o),
      .l0_core_rd_o    (l0_core_rd_o),
      .l0_index_o      (l0_index_o),
      .l0_row_o        (l0_row_o),
      .l1_valid_o      (l1_valid_q),
      .l1_kind_o       (l1_kind_q),
      .l1_replay_o     (l1_replay_q),
      .l1_st_rep_o     (l1_st_rep_q),
      .l1_addr_o       (l1_addr_q),
      .l1_be_o         (l1_be_q),
      .l1_wdata_o      (l1_wdata_q),
      .l1_user_o       (l1_user_q),
      .l1_lock_o       (l1_lock_q),
      .l1_seq_o        (l1_seq_q),
      .l1_way_o        (l1_way_q),
      .l1_writes_o     (l1_writes)
  );

  // ---------------------------------------------------------------------------------------------
  // L1: lookup result and action (ib_dcache_lookup)
  // ---------------------------------------------------------------------------------------------
  logic     [DcRowW-1:0] l1_row;
  logic                  l1_read;
  logic                  l1_read_behind;
  logic                  l1_store;
  logic                  l1_store_behind;
  logic                  l1_sq;
  logic                  l1_copy;
  mem_rsp_t              l1_rsp;
  logic                  l1_rsp_valid;
  logic                  ld_resolve;
  logic                  ld_to_wait;
  logic                  ld_to_ms;
  logic                  ld_to_uc;
  logic     [   MsW-1:0] free_idx;
  logic     [   MsW-1:0] rd_ms_idx;
  logic                  sq_resolve;
  dcs_rsp_t              sq_rsp;
  logic                  sq_to_wait;
  logic                  sq_to_ms;
  logic                  sq_to_wbb;
  logic                  sq_to_amo;
  logic                  sr_to_wait;
  logic                  scrub_set;
  logic                  wr_hit;
  logic     [      31:0] hit_word;
  logic     [       1:0] hw;
  logic                  alloc;

  assign l1_row = l1_addr_q[DcRowLsb+:DcRowW];

  // Cacheability of the lookup in L1 (ib_dcache_cacheable): the cache enable, the memory
  // attribute regions, the held AMO's failed refill and the stores drained while the cache was
  // disabled.
  logic l1_dc_en;
  logic st_nc_q;

  ib_dcache_cacheable u_cacheable (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dc_en_i       (dc_en_i),
      .pma_i         (pma_i),
      .l1_kind_i     (l1_kind_q),
      .l1_seq_op_i   (l1_seq_q.op),
      .l1_addr_i     (l1_addr_q),
      .sq_ferr_i     (sq_ferr_q),
      .sq_ferr_line_i(sq_ferr_line_q),
      .st_valid_i    (st_valid_i),
      .stores_held_i (stores_held_o),
      .l1_dc_en_o    (l1_dc_en),
      .st_nc_o       (st_nc_q)
  );

  // The waiting store's drop after its line's upgrade failed (ib_dcache_held): its lookup drops
  // the store instead of asking for the upgrade again.
  logic st_drop_q;
  logic l1_st_drop;

  assign l1_st_drop = st_drop_q && l1_store && l1_st_rep_q;

  ib_dcache_lookup #(
      .Cfg      (Cfg),
      .mem_rsp_t(mem_rsp_t)
  ) u_lookup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dc_en_i        (l1_dc_en),
      .rd_deny_i      (rd_deny_i),
      .rd_live_i      (rd_live_i),
      .rd_oldest_i    (rd_oldest_i),
      .l1_valid_i     (l1_valid_q),
      .l1_kind_i      (l1_kind_q),
      .l1_addr_i      (l1_addr_q),
      .l1_be_i        (l1_be_q),
      .l1_wdata_i     (l1_wdata_q),
      .l1_user_i      (l1_user_q),
      .l1_lock_i      (l1_lock_q),
      .l1_seq_i       (l1_seq_q),
      .l1_way_i       (l1_way_q),
      .l1_replay_i    (l1_replay_q),
      .l1_st_rep_i    (l1_st_rep_q),
      .st_drop_i      (l1_st_drop),
      .ld_pend_i      (ld_pend_q),
      .sr_pend_i      (sr_pend_q),
      .scrub_busy_i   (scrub_q),
      .tag_i          (tag_i),
      .data_i         (data_i),
      .valid_i        (valid_i),
      .unique_i       (unique_i),
      .dirty_i        (dirty_i),
      .plru_victim_i  (plru_victim_i),
      .ms_active_i    (ms_active_i),
      .ms_line_i      (ms_line_i),
      .ms_way_i       (ms_way_i),
      .ms_upg_i       (ms_upg_i),
      .ms_merge_ok_i  (ms_merge_ok_i),
      .ms_fb_line_i   (ms_fb_line_i),
      .ms_snp_take_o  (ms_snp_take_o),
      .wb_busy_i      (wb_busy_i),
      .wb_full_i      (wb_full_i),
      .sl_free_i      (sl_free_i),
      .snp_keep_i     (snp_keep_i),
      .el_free_i      (el_free_i),
      .wb_line_i      (wb_line_i),
      .wb_index_i     (wb_index_i),
      .wb_way_i       (wb_way_i),
      .uc_idle_i      (uc_idle_i),
      .dev_valid_i    (dev_valid_i),
      .walk_op_i      (walk_op_i),
      .st_we_o        (st_we_o),
      .st_windex_o    (st_windex_o),
      .st_wrow_o      (st_wrow_o),
      .st_wcode_o     (st_wcode_o),
      .a_en_o         (a_en_o),
      .a_index_o      (a_index_o),
      .a_way_o        (a_way_o),
      .a_valid_we_o   (a_valid_we_o),
      .a_valid_o      (a_valid_o),
      .a_unique_we_o  (a_unique_we_o),
      .a_unique_o     (a_unique_o),
      .a_dirty_we_o   (a_dirty_we_o),
      .a_dirty_o      (a_dirty_o),
      .a_touch_o      (a_touch_o),
      .evict_valid_o  (evict_valid_o),
      .evict_addr_o   (evict_addr_o),
      .evict_set_o    (evict_set_o),
      .walk_done_o    (walk_done_o),
      .wb_load_o      (wb_load_o),
      .wb_load_line_o (wb_load_line_o),
      .wb_load_index_o(wb_load_index_o),
      .wb_load_way_o  (wb_load_way_o),
      .wb_load_snp_o  (wb_load_snp_o),
      .wb_load_ev_o   (wb_load_ev_o),
      .snp_res_valid_o(snp_res_valid_o),
      .snp_res_o      (snp_res_o),
      .snp_buf_o      (snp_buf_o),
      .ms_alloc_o     (ms_alloc_o),
      .ms_line_o      (ms_line_o),
      .ms_way_o       (ms_way_o),
      .ms_word_o      (ms_word_o),
      .ms_user_o      (ms_user_o),
      .ms_op_o        (ms_op_o),
      .ms_store_o     (ms_store_o),
      .ms_store_row_o (ms_store_row_o),
      .ms_store_be_o  (ms_store_be_o),
      .ms_store_data_o(ms_store_data_o),
      .uc_rd_o        (uc_rd_o),
      .uc_wr_o        (uc_wr_o),
      .uc_addr_o      (uc_addr_o),
      .uc_be_o        (uc_be_o),
      .uc_data_o      (uc_data_o),
      .uc_user_o      (uc_user_o),
      .read_o         (l1_read),
      .read_behind_o  (l1_read_behind),
      .store_o        (l1_store),
      .store_behind_o (l1_store_behind),
      .seq_o          (l1_sq),
      .copy_o         (l1_copy),
      .rsp_valid_o    (l1_rsp_valid),
      .rsp_o          (l1_rsp),
      .ld_resolve_o   (ld_resolve),
      .ld_to_wait_o   (ld_to_wait),
      .ld_to_ms_o     (ld_to_ms),
      .ld_to_uc_o     (ld_to_uc),
      .free_idx_o     (free_idx),
      .rd_ms_idx_o    (rd_ms_idx),
      .sq_resolve_o   (sq_resolve),
      .sq_rsp_o       (sq_rsp),
      .sq_to_wait_o   (sq_to_wait),
      .sq_to_ms_o     (sq_to_ms),
      .sq_to_wbb_o    (sq_to_wbb),
      .sq_to_amo_o    (sq_to_amo),
      .sr_to_wait_o   (sr_to_wait),
      .scrub_set_o    (scrub_set),
      .wr_hit_o       (wr_hit),
      .hit_word_o     (hit_word),
      .hit_way_o      (hw),
      .alloc_o        (alloc),
      .ev_valid_o     (ev_valid_o),
      .ev_o           (ev_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Pending read (ib_dcache_ldq): answers (L1 hit, fill buffer, uncached read) and next state
  // ---------------------------------------------------------------------------------------------
  logic ms_cw;
  logic uc_cw;

  ib_dcache_ldq #(
      .Cfg      (Cfg),
      .mem_rsp_t(mem_rsp_t)
  ) u_ldq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .l1_read_i       (l1_read),
      .l1_read_behind_i(l1_read_behind),
      .l1_addr_i       (l1_addr_q),
      .l1_user_i       (l1_user_q),
      .l1_lock_i       (l1_lock_q),
      .ld_resolve_i    (ld_resolve),
      .ld_to_wait_i    (ld_to_wait),
      .ld_to_ms_i      (ld_to_ms),
      .ld_to_uc_i      (ld_to_uc),
      .rd_ms_idx_i     (rd_ms_idx),
      .ld_replay_i     (ld_replay),
      .l1_rsp_valid_i  (l1_rsp_valid),
      .l1_rsp_i        (l1_rsp),
      .ms_fb_word_o    (ms_fb_word_o),
      .ms_fb_valid_i   (ms_fb_valid_i),
      .ms_fb_data_i    (ms_fb_data_i),
      .ms_fb_err_i     (ms_fb_err_i),
      .uc_rd_done_i    (uc_rd_done_i),
      .uc_rd_data_i    (uc_rd_data_i),
      .uc_rd_err_i     (uc_rd_err_i),
      .rd_rsp_valid_o  (rd_rsp_valid_o),
      .rd_rsp_o        (rd_rsp_o),
      .ld_pend_o       (ld_pend_q),
      .ld_wait_o       (ld_wait_q),
      .ld_ms_o         (ld_ms_q),
      .ld_uc_o         (ld_uc_q),
      .ld_addr_o       (ld_addr_q),
      .ld_user_o       (ld_user_q),
      .ld_lock_o       (ld_lock_q),
      .ld2_o           (ld2_q),
      .ms_cw_o         (ms_cw),
      .uc_cw_o         (uc_cw)
  );

  // ---------------------------------------------------------------------------------------------
  // Held requests: sequenced answer and hold, AMO word, waiting stores, scrub
  // ---------------------------------------------------------------------------------------------
  ib_dcache_held #(
      .Cfg(Cfg)
  ) u_held (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dcs_req_i        (dcs_req_i),
      .dcs_take_i       (dcs_take),
      .dcs_all_take_i   (dcs_all_take),
      .any_dirty_i      (any_dirty_i),
      .hold_ok_i        (sq_ok),
      .uc_idle_i        (uc_idle_i),
      .sq_pend_o        (sq_pend_q),
      .hold_o           (sq_hold_q),
      .fill_err_o       (sq_ferr_q),
      .fill_err_line_o  (sq_ferr_line_q),
      .sq_req_o         (sq_req_q),
      .dcs_done_o       (done_q),
      .dcs_rsp_o        (dcs_rsp_o),
      .l1_addr_i        (l1_addr_q),
      .l1_be_i          (l1_be_q),
      .l1_wdata_i       (l1_wdata_q),
      .l1_user_i        (l1_user_q),
      .l1_sq_i          (l1_sq),
      .sq_resolve_i     (sq_resolve),
      .sq_rsp_i         (sq_rsp),
      .sq_to_wait_i     (sq_to_wait),
      .sq_to_ms_i       (sq_to_ms),
      .sq_to_wbb_i      (sq_to_wbb),
      .sq_to_amo_i      (sq_to_amo),
      .free_idx_i       (free_idx),
      .hit_word_i       (hit_word),
      .hit_way_i        (hw),
      .l1_store_i       (l1_store),
      .l1_st_rep_i      (l1_st_rep_q),
      .l1_store_behind_i(l1_store_behind),
      .sr_to_wait_i     (sr_to_wait),
      .scrub_set_i      (scrub_set),
      .wr_hit_i         (wr_hit),
      .fill_done_i      (fill_done_i),
      .ms_fill_err_i    (ms_fill_err_i),
      .ms_fill_lost_i   (ms_fill_lost_i),
      .ms_active_i      (ms_active_i),
      .ms_line_i        (ms_line_i),
      .ms_upg_i         (ms_upg_i),
      .ms_st_wait_o     (ms_st_wait_o),
      .st_drop_o        (st_drop_q),
      .wb_busy_i        (wb_busy_i != '0),
      .walk_active_i    (walk_active_i),
      .sr_pend_o        (sr_pend_q),
      .sr1_o            (sr1_q),
      .sr_addr_o        (sr_addr_q),
      .sr_be_o          (sr_be_q),
      .sr_data_o        (sr_data_q),
      .sr_user_o        (sr_user_q),
      .amo_o            (amo_q),
      .amo_old_o        (amo_old_o),
      .amo_src_o        (amo_src_o),
      .amo_op_o         (amo_op_o),
      .amo_index_o      (amo_index_o),
      .amo_row_o        (amo_row_o),
      .amo_half_o       (amo_half_o),
      .amo_way_o        (amo_way_o),
      .scrub_o          (scrub_q),
      .scrub_index_o    (scrub_index_o),
      .scrub_row_o      (scrub_row_o),
      .scrub_half_o     (scrub_half_o),
      .scrub_way_o      (scrub_way_o),
      .scrub_word_o     (scrub_word_o),
      .scrub_take_i     (scrub_take_i),
      .scrub_cancel_i   (scrub_cancel_i)
  );

  assign dcs_done_o     = done_q;
  assign amo_o          = amo_q;
  assign scrub_o        = scrub_q;

  // ---------------------------------------------------------------------------------------------
  // Copy rows to the write-back buffer, engine hazard flag
  // ---------------------------------------------------------------------------------------------
  assign wb_row_valid_o = l1_copy;
  assign wb_row_o       = l1_row;
  assign wb_row_code_o  = data_i[l1_way_q];
  assign l1_writes_o    = l1_writes;

  // The parts of the held sequenced request that only the engine or the held register read.
  logic unused_req;
  assign unused_req = ^sq_req_q;
  assign perf_miss_o = alloc;
  assign perf_wait_o = ld_pend_q;
  assign stores_held_o = sr_pend_q || (l1_valid_q && (l1_kind_q == LK_STORE));
  // The core's clock may stop (WFI) only when nothing is left to answer it: no access in L1, no
  // pending or second read, no sequenced operation, no held store (it may evict a line).
  assign core_idle_o   = !l1_valid_q && !ld_pend_q && !ld2_q && !sq_pend_q && !sq_hold_q && !done_q
                      && !sr_pend_q && !sr1_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Reads are answered in order: no read enters L1 while another is pending.
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_read && l1_replay_q |-> ld_pend_q && !ld_wait_q && !ld_ms_q && !ld_uc_q);
  a_two_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l1_read_behind |-> !ld2_q);
  // Answers never collide.
  a_rsp_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({l1_rsp_valid, ms_cw, uc_cw}));
  // The AMO write comes in the cycle after its L1, with L0 free for it.
  // A snoop's lookup never meets a data write in L1 or the engine.
  a_snp_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_gnt_o |-> !eng_copy_i && !amo_q);
  a_amo_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_q |-> !l1_valid_q);
  // A store committed while the cache was disabled never enters a line's refill: it neither
  // allocates an MSHR nor merges into one (it is written to memory by the uncached path).
  a_nc_store_no_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_valid_q && (l1_kind_q == LK_STORE) && st_nc_q |-> (ms_alloc_o == '0) && (ms_store_o == '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_ctrl
