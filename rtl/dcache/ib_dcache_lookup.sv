// ib_dcache_lookup: stage L1 of the D-cache lookup pipeline (combinational).
// Function: tag compare with parity, SECDED decode of the addressed word of every way (in
//   parallel with the compare), way select, pseudo-LRU victim with the ways other MSHRs reserve,
//   and the effects of the lookup's action (ib_dcache_lk_act: read answer or wait, store or SC
//   write, AMO old word, cache-block operation, MSHR allocation, store merge into an MSHR's
//   overlay, uncached request, walk step, snoop answer): partial stores merged with the decoded
//   word and re-encoded, the write-back buffer load (dirty victim, CBO, walk, snoop and evict
//   lines), the MSHR ports, state update port A, evict pulse, error event (ib_dcache_lk_state).
// Latency: combinational from the L1 registers (ib_dcache_l0) and the RAM outputs; the
//   controller registers every decision (one register here: the way a held AMO keeps).
// Handshakes: none (decisions for ib_dcache_ctrl, which holds the ports and the registers).
module ib_dcache_lookup
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault,
    parameter type mem_rsp_t = ib_pkg::ib_mem_rsp_t,
    localparam int unsigned Ways = Cfg.DcacheWays,
    localparam int unsigned WayW = (Cfg.DcacheWays > 2) ? 2 : 1,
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
    input logic rd_deny_i,  // a read in L1 is PMP-denied: no access, answered with an error
    input logic rd_live_i,  // the read answered next belongs to the live uop in ME
    input logic rd_oldest_i,  // and that uop is the oldest: an uncached read may be issued
    // L1 registers of the controller
    input logic l1_valid_i,
    input dc_lk_kind_e l1_kind_i,
    input logic [31:0] l1_addr_i,
    input logic [7:0] l1_be_i,
    input logic [63:0] l1_wdata_i,
    input logic l1_user_i,
    input logic l1_lock_i,  // the read is an LR
    input dcs_req_t l1_seq_i,
    input logic [1:0] l1_way_i,
    input logic l1_replay_i,  // replay of the pending read
    input logic l1_st_rep_i,  // replay of the waiting store
    input logic st_drop_i,  // ... which is dropped: its line's upgrade failed
    input logic ld_pend_i,  // a read is pending
    input logic sr_pend_i,  // a store waits
    input logic scrub_busy_i,  // the scrub register is full
    // Arrays (RAM outputs and registered state of the lookup read)
    input logic [Ways-1:0][TagEW-1:0] tag_i,
    input logic [Ways-1:0][1:0][DcCodeW-1:0] data_i,
    input logic [Ways-1:0] valid_i,
    input logic [Ways-1:0] unique_i,
    input logic [Ways-1:0] dirty_i,
    input logic [1:0] plru_victim_i,
    // MSHRs, write-back buffer, uncached path, walk
    input logic [Mshrs-1:0] ms_active_i,
    input logic [Mshrs-1:0][DcLineW-1:0] ms_line_i,
    input logic [Mshrs-1:0][1:0] ms_way_i,
    input logic [Mshrs-1:0] ms_upg_i,  // the MSHR's request is an upgrade (CleanUnique)
    input logic [Mshrs-1:0] ms_merge_ok_i,  // a store may merge into its fill
    input logic [Mshrs-1:0] ms_fb_line_i,  // its buffer holds the line (the upgrade's stores)
    input logic [NB-1:0] wb_busy_i,  // per buffer line (write-back lines, snoop line)
    input logic wb_full_i,  // no write-back line can be loaded
    input logic sl_free_i,  // the snoop line can be loaded
    input logic el_free_i,  // the evict line can be loaded
    input logic snp_keep_i,  // the snoop in L1 is to Shared: its line stays, Shared
    input logic [NB-1:0][DcLineW-1:0] wb_line_i,
    input logic [NB-1:0][IndexW-1:0] wb_index_i,  // set and way the line was copied from
    input logic [NB-1:0][1:0] wb_way_i,
    input logic uc_idle_i,
    input logic dev_valid_i,
    input dc_walk_op_e walk_op_i,
    // Store and SC write
    output logic [Ways-1:0][1:0] st_we_o,
    output logic [IndexW-1:0] st_windex_o,
    output logic [DcRowW-1:0] st_wrow_o,
    output logic [DcCodeW-1:0] st_wcode_o,
    // State update port A, evict pulse, walk step done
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
    output logic evict_valid_o,
    output logic [31:0] evict_addr_o,
    output logic evict_set_o,  // only the set of evict_addr_o is known (tag parity error)
    output logic walk_done_o,
    // Write-back buffer load
    output logic wb_load_o,
    output logic [DcLineW-1:0] wb_load_line_o,
    output logic [IndexW-1:0] wb_load_index_o,
    output logic [1:0] wb_load_way_o,
    output logic wb_load_snp_o,  // the load is the snoop line's
    output logic wb_load_ev_o,  // the load is the evict line's (an Evict)
    // Snoop decision
    output logic snp_res_valid_o,
    output dc_snp_res_e snp_res_o,
    output logic [NbW-1:0] snp_buf_o,  // buffer line holding the data
    // MSHR allocation and store merge
    output logic [Mshrs-1:0] ms_alloc_o,
    output logic [DcLineW-1:0] ms_line_o,
    output logic [1:0] ms_way_o,
    output logic [2:0] ms_word_o,
    output logic ms_user_o,
    output ib_coh_pkg::coh_req_op_e ms_op_o,  // ReadShared, ReadUnique or CleanUnique
    output logic [Mshrs-1:0] ms_store_o,
    output logic [Mshrs-1:0] ms_snp_take_o,  // a to-Invalid snoop takes the MSHR's line
    output logic [DcRowW-1:0] ms_store_row_o,
    output logic [7:0] ms_store_be_o,
    output logic [63:0] ms_store_data_o,
    // Uncached request
    output logic uc_rd_o,
    output logic uc_wr_o,
    output logic [31:0] uc_addr_o,
    output logic [7:0] uc_be_o,
    output logic [63:0] uc_data_o,
    output logic uc_user_o,
    // Decisions for the controller's registers
    output logic read_o,  // a read is in L1
    output logic read_behind_o,  // behind a pending read
    output logic store_o,  // a store is in L1
    output logic store_behind_o,  // behind a waiting store
    output logic seq_o,  // a sequenced operation
    output logic copy_o,  // a copy row
    output logic rsp_valid_o,  // read answer
    output mem_rsp_t rsp_o,
    output logic ld_resolve_o,
    output logic ld_to_wait_o,
    output logic ld_to_ms_o,
    output logic ld_to_uc_o,
    output logic [MsW-1:0] free_idx_o,  // MSHR allocated
    output logic [MsW-1:0] rd_ms_idx_o,  // MSHR the read is bound to (allocated or filling)
    output logic sq_resolve_o,
    output dcs_rsp_t sq_rsp_o,
    output logic sq_to_wait_o,
    output logic sq_to_ms_o,
    output logic sq_to_wbb_o,
    output logic sq_to_amo_o,
    output logic sr_to_wait_o,
    output logic scrub_set_o,  // scrub the hit word
    output logic wr_hit_o,  // a store or SC writes
    output logic [31:0] hit_word_o,  // decoded hit word
    output logic [1:0] hit_way_o,
    output logic alloc_o,  // an MSHR is allocated
    // Error event (one detector: a lookup finds a tag parity error or checks one data word)
    output logic ev_valid_o,
    output ib_err_event_t ev_o
);

  // ---------------------------------------------------------------------------------------------
  // L1: tag compare, parity, decode, way select
  // ---------------------------------------------------------------------------------------------
  logic [ IndexW-1:0] l1_index;
  logic [ DcRowW-1:0] l1_row;
  logic               l1_half;
  logic [   TagW-1:0] l1_tag;
  logic [DcLineW-1:0] l1_line;
  logic [   Ways-1:0] way_perr;
  logic [   Ways-1:0] way_hit;
  logic               hit;
  logic [        1:0] hw;  // hit way
  logic               perr;
  logic [        1:0] pw;  // first way with a parity error
  logic [       31:0] hit_word;
  logic               hit_single;
  logic               hit_double;
  logic [        6:0] hit_synd;
  logic               hit_dirty;
  logic               hit_unique;

  assign l1_index = l1_addr_i[DcOffW+:IndexW];
  assign l1_row   = l1_addr_i[4:3];
  assign l1_half  = l1_addr_i[2];
  assign l1_tag   = l1_addr_i[31-:TagW];
  assign l1_line  = l1_addr_i[31:DcOffW];

  ib_dcache_lk_tag #(
      .Cfg(Cfg)
  ) u_tag (
      .dc_en_i     (dc_en_i),
      .tag_cmp_i   (l1_tag),
      .half_i      (l1_half),
      .tag_i       (tag_i),
      .data_i      (data_i),
      .valid_i     (valid_i),
      .dirty_i     (dirty_i),
      .way_hit_o   (way_hit),
      .way_perr_o  (way_perr),
      .hit_o       (hit),
      .hit_way_o   (hw),
      .perr_o      (perr),
      .par_way_o   (pw),
      .hit_word_o  (hit_word),
      .hit_single_o(hit_single),
      .hit_double_o(hit_double),
      .hit_synd_o  (hit_synd),
      .hit_dirty_o (hit_dirty)
  );

  assign hit_unique = unique_i[hw[WayW-1:0]];

  // The way of the line an AMO answered "again" needs (its refill's way, or its Shared line's for
  // the upgrade), kept from replacement until the sequenced port's next lookup: an interrupt
  // taken while the AMO waits lets a handler run before it is asked again, and the handler's
  // misses into the set would otherwise evict the line and make the AMO refill at every take.
  // Only the victim choice avoids the way (a cache-block operation, a walk or an error may
  // still remove the line); the next sequenced lookup, the AMO's own or another's, ends it.
  logic              pin_q;
  logic [IndexW-1:0] pin_index_q;
  logic [  WayW-1:0] pin_way_q;
  logic [  Ways-1:0] pinned;

  always_comb begin
    pinned = '0;
    if (pin_q && (pin_index_q == l1_index)) pinned[pin_way_q] = 1'b1;
  end

  // Line held elsewhere, victim.
  logic           in_ms;
  logic [MsW-1:0] in_ms_idx;
  logic [MsW-1:0] free_idx;
  logic           in_wbb;
  logic [NbW-1:0] in_wbb_idx;
  logic [    1:0] victim;
  logic           victim_valid;
  logic           victim_dirty;
  logic           walk_held;
  logic           can_alloc;
  logic           can_upg;

  ib_dcache_lk_victim #(
      .Cfg(Cfg)
  ) u_victim (
      .line_i        (l1_line),
      .index_i       (l1_index),
      .walk_way_i    (l1_way_i),
      .valid_i       (valid_i),
      .dirty_i       (dirty_i),
      .plru_victim_i (plru_victim_i),
      .pinned_i      (pinned),
      .tag_i         (tag_i),
      .ms_active_i   (ms_active_i),
      .ms_line_i     (ms_line_i),
      .ms_way_i      (ms_way_i),
      .wb_busy_i     (wb_busy_i),
      .wb_full_i     (wb_full_i),
      .wb_line_i     (wb_line_i),
      .wb_index_i    (wb_index_i),
      .wb_way_i      (wb_way_i),
      .uc_idle_i     (uc_idle_i),
      .el_free_i     (el_free_i),
      .in_ms_o       (in_ms),
      .in_ms_idx_o   (in_ms_idx),
      .free_idx_o    (free_idx),
      .in_wbb_o      (in_wbb),
      .in_wbb_idx_o  (in_wbb_idx),
      .victim_o      (victim),
      .victim_valid_o(victim_valid),
      .victim_dirty_o(victim_dirty),
      .walk_held_o   (walk_held),
      .can_alloc_o   (can_alloc),
      .can_upg_o     (can_upg)
  );

  // ---------------------------------------------------------------------------------------------
  // L1: actions
  // ---------------------------------------------------------------------------------------------
  logic [        3:0] st_be4;
  logic [       31:0] st_word;
  logic               st_part;
  logic [       31:0] wr_word;  // word written by a store or SC hit
  logic [DcCodeW-1:0] wr_code;

  assign st_be4  = l1_half ? l1_be_i[7:4] : l1_be_i[3:0];
  assign st_word = l1_half ? l1_wdata_i[63:32] : l1_wdata_i[31:0];
  assign st_part = (st_be4 != 4'hf);

  always_comb begin
    wr_word = l1_seq_i.wdata;
    if (l1_kind_i == LK_STORE) begin
      for (int unsigned b = 0; b < 4; b++) begin
        wr_word[b*8+:8] = st_be4[b] ? st_word[b*8+:8] : hit_word[b*8+:8];
      end
    end
  end

  ib_secded_enc u_enc (
      .data_i(wr_word),
      .code_o(wr_code)
  );

  assign st_windex_o = l1_index;
  assign st_wrow_o   = l1_row;
  assign st_wcode_o  = wr_code;

  // Decisions of this cycle.
  logic                    l1_rsp_valid;
  mem_rsp_t                l1_rsp;
  logic                    ld_resolve;  // the read in L1 is answered
  logic                    ld_to_wait;
  logic                    ld_to_ms;
  logic                    ld_to_uc;
  logic                    sq_resolve;  // the sequenced operation is done now
  dcs_rsp_t                sq_rsp;
  logic                    sq_to_wait;
  logic                    sq_to_ms;
  logic                    sq_to_wbb;
  logic                    sq_to_amo;
  logic                    sr_to_wait;
  logic                    sr_resolve;
  logic                    scrub_set;
  logic                    alloc;
  logic                    alloc_unique;
  logic                    upg;
  logic                    share_hit;
  logic                    alloc_store;
  logic                    merge;
  logic                    ev_par;
  logic                    ev_ecc;
  ib_err_class_e           ecc_cls;
  logic                    inval_hit;  // invalidate the hit way
  logic                    evict;
  logic          [   31:0] evict_addr;
  logic                    walk_adv;
  logic                    wr_hit;  // write the hit way's word
  logic                    wb_load_act;  // a CBO or walk step loads the write-back buffer
  logic                    ev_load;  // a line leaving the cache loads the evict line
  logic                    snp_load;  // a snoop loads the snoop line
  dc_snp_res_e             snp_res;
  logic          [NbW-1:0] snp_buf;

  logic                    l1_read;
  logic                    l1_aximem;  // the address lies in AXI memory
  logic                    l1_read_behind;
  logic                    l1_store_behind;
  logic                    l1_store;
  logic                    l1_sq;
  logic                    l1_walk;
  logic                    l1_copy;
  logic                    l1_snp;

  assign l1_read         = l1_valid_i && (l1_kind_i == LK_READ);
  assign l1_aximem       = ib_in_pow2(l1_addr_i, Cfg.AxiMemBase, IbAxiMemSizeLog2);
  assign l1_read_behind  = l1_read && !l1_replay_i && ld_pend_i;
  assign l1_store_behind = l1_store && !l1_st_rep_i && sr_pend_i;
  assign l1_store        = l1_valid_i && (l1_kind_i == LK_STORE);
  assign l1_sq           = l1_valid_i && (l1_kind_i == LK_SEQ);
  assign l1_walk         = l1_valid_i && (l1_kind_i == LK_WALK);
  assign l1_copy         = l1_valid_i && (l1_kind_i == LK_COPY);
  assign l1_snp          = l1_valid_i && (l1_kind_i == LK_SNOOP);

  // Walk step: the way of the step.
  logic [TagW-1:0] walk_tag;
  logic            walk_valid;
  logic            walk_dirty;
  logic            walk_perr;

  assign walk_tag   = tag_i[l1_way_i][TagW-1:0];
  assign walk_valid = valid_i[l1_way_i[WayW-1:0]];
  assign walk_dirty = dirty_i[l1_way_i[WayW-1:0]];
  assign walk_perr  = walk_valid && (^tag_i[l1_way_i]);

  // The action of the lookup (ib_dcache_lk_act).
  ib_dcache_lk_act #(
      .Cfg      (Cfg),
      .mem_rsp_t(mem_rsp_t)
  ) u_act (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dc_en_i       (dc_en_i),
      .rd_deny_i     (rd_deny_i),
      .rd_live_i     (rd_live_i),
      .rd_oldest_i   (rd_oldest_i),
      .scrub_busy_i  (scrub_busy_i),
      .read_i        (l1_read),
      .read_behind_i (l1_read_behind),
      .read_lock_i   (l1_lock_i),
      .store_i       (l1_store),
      .store_behind_i(l1_store_behind),
      .st_drop_i     (st_drop_i),
      .seq_i         (l1_sq),
      .seq_op_i      (l1_seq_i.op),
      .snp_i         (l1_snp),
      .walk_i        (l1_walk),
      .aximem_i      (l1_aximem),
      .st_part_i     (st_part),
      .hit_i         (hit),
      .way_hit_i     (way_hit),
      .way_perr_i    (way_perr),
      .perr_i        (perr),
      .hit_single_i  (hit_single),
      .hit_double_i  (hit_double),
      .hit_dirty_i   (hit_dirty),
      .hit_unique_i  (hit_unique),
      .hit_word_i    (hit_word),
      .in_ms_i       (in_ms),
      .in_ms_upg_i   (ms_upg_i[in_ms_idx]),
      .in_ms_merge_i (ms_merge_ok_i[in_ms_idx]),
      .in_ms_fbl_i   (ms_fb_line_i[in_ms_idx]),
      .can_alloc_i   (can_alloc),
      .can_upg_i     (can_upg),
      .snp_keep_i    (snp_keep_i),
      .in_wbb_i      (in_wbb),
      .in_wbb_idx_i  (in_wbb_idx),
      .wb_full_i     (wb_full_i),
      .el_free_i     (el_free_i),
      .sl_free_i     (sl_free_i),
      .uc_idle_i     (uc_idle_i),
      .dev_valid_i   (dev_valid_i),
      .walk_perr_i   (walk_perr),
      .walk_valid_i  (walk_valid),
      .walk_dirty_i  (walk_dirty),
      .walk_held_i   (walk_held),
      .walk_op_i     (walk_op_i),
      .rsp_valid_o   (l1_rsp_valid),
      .rsp_o         (l1_rsp),
      .ld_resolve_o  (ld_resolve),
      .ld_to_wait_o  (ld_to_wait),
      .ld_to_ms_o    (ld_to_ms),
      .ld_to_uc_o    (ld_to_uc),
      .sq_resolve_o  (sq_resolve),
      .sq_rsp_o      (sq_rsp),
      .sq_to_wait_o  (sq_to_wait),
      .sq_to_ms_o    (sq_to_ms),
      .sq_to_wbb_o   (sq_to_wbb),
      .sq_to_amo_o   (sq_to_amo),
      .sr_to_wait_o  (sr_to_wait),
      .sr_resolve_o  (sr_resolve),
      .scrub_set_o   (scrub_set),
      .alloc_o       (alloc),
      .alloc_unique_o(alloc_unique),
      .upg_o         (upg),
      .alloc_store_o (alloc_store),
      .merge_o       (merge),
      .inval_hit_o   (inval_hit),
      .share_hit_o   (share_hit),
      .wr_hit_o      (wr_hit),
      .walk_adv_o    (walk_adv),
      .wb_load_act_o (wb_load_act),
      .uc_rd_o       (uc_rd_o),
      .uc_wr_o       (uc_wr_o),
      .snp_load_o    (snp_load),
      .snp_res_o     (snp_res),
      .snp_buf_o     (snp_buf),
      .ev_par_o      (ev_par),
      .ev_ecc_o      (ev_ecc),
      .ecc_cls_o     (ecc_cls)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_q <= 1'b0;
    end else if (l1_sq) begin
      pin_q <= (l1_seq_i.op == DCS_AMO) && (alloc || upg);
    end
  end

  always_ff @(posedge clk_i) begin
    if (l1_sq && (l1_seq_i.op == DCS_AMO) && (alloc || upg)) begin
      pin_index_q <= l1_index;
      pin_way_q   <= alloc ? victim[WayW-1:0] : hw[WayW-1:0];
    end
  end

  // Write-back buffer load: victim of an allocation, dirty CBO hit, dirty walk line; the snoop
  // line: a dirty line a snoop takes; the evict line: a line leaving the cache otherwise (a
  // clean victim, a flushed clean line, an invalidated line; with its address known, and not
  // a snoop's, which the L2 knows of). Every action that drops a line with its address known
  // waits for the evict line (a clean line with a double-bit error stays while it is busy).
  always_comb begin
    wb_load_line_o  = {tag_i[victim][TagW-1:0], l1_index};
    wb_load_index_o = l1_index;
    wb_load_way_o   = victim;
    if (ev_load) begin
      wb_load_line_o = evict_addr[31:DcOffW];
      wb_load_way_o  = a_way_o;
    end else if (l1_snp) begin
      wb_load_line_o = l1_line;
      wb_load_way_o  = hw;
    end else if (l1_sq && !alloc) begin
      // A CBO clean or flush of the hit line (an AMO's allocation takes the victim above).
      wb_load_line_o = l1_line;
      wb_load_way_o  = hw;
    end else if (l1_walk) begin
      wb_load_line_o = {walk_tag, l1_index};
      wb_load_way_o  = l1_way_i;
    end
  end

  // The victim goes to the write-back buffer when dirty.
  logic victim_wb;
  assign victim_wb       = alloc && victim_dirty;
  assign ev_load         = evict && !ev_par && !l1_snp && !victim_wb && !wb_load_act && el_free_i;
  assign wb_load_o       = wb_load_act || victim_wb || snp_load || ev_load;
  assign wb_load_snp_o   = snp_load;
  assign wb_load_ev_o    = ev_load;
  assign snp_res_valid_o = l1_snp;
  assign snp_res_o       = snp_res;
  assign snp_buf_o       = snp_buf;

  // State update port A, evict pulse, error event.
  ib_dcache_lk_state #(
      .Cfg(Cfg)
  ) u_state (
      .read_i        (l1_read),
      .read_behind_i (l1_read_behind),
      .rd_live_i     (rd_live_i),
      .store_i       (l1_store),
      .seq_i         (l1_sq),
      .walk_i        (l1_walk),
      .addr_i        (l1_addr_i[31:2]),
      .index_i       (l1_index),
      .tag_cmp_i     (l1_tag),
      .walk_way_i    (l1_way_i),
      .tag_i         (tag_i),
      .dirty_i       (dirty_i),
      .hit_unique_i  (hit_unique),
      .walk_op_i     (walk_op_i),
      .hit_i         (hit),
      .hit_way_i     (hw),
      .par_way_i     (pw),
      .hit_double_i  (hit_double),
      .hit_synd_i    (hit_synd),
      .victim_i      (victim),
      .victim_valid_i(victim_valid),
      .walk_tag_i    (walk_tag),
      .walk_valid_i  (walk_valid),
      .walk_dirty_i  (walk_dirty),
      .ev_par_i      (ev_par),
      .ev_ecc_i      (ev_ecc),
      .ecc_cls_i     (ecc_cls),
      .alloc_i       (alloc),
      .walk_adv_i    (walk_adv),
      .wb_load_act_i (wb_load_act),
      .inval_hit_i   (inval_hit),
      .share_hit_i   (share_hit),
      .upg_i         (upg),
      .wr_hit_i      (wr_hit),
      .amo_i         (sq_to_amo),
      .a_en_o        (a_en_o),
      .a_index_o     (a_index_o),
      .a_way_o       (a_way_o),
      .a_valid_we_o  (a_valid_we_o),
      .a_valid_o     (a_valid_o),
      .a_unique_we_o (a_unique_we_o),
      .a_unique_o    (a_unique_o),
      .a_dirty_we_o  (a_dirty_we_o),
      .a_dirty_o     (a_dirty_o),
      .a_touch_o     (a_touch_o),
      .evict_o       (evict),
      .evict_addr_o  (evict_addr),
      .ev_valid_o    (ev_valid_o),
      .ev_o          (ev_o)
  );

  // The read answer's valid (the same decision as ib_dcache_lk_act's, whose priority chain puts
  // the late terms first): the answer valid feeds the LSU's ME stall, so it is formed as a flat
  // OR of products of parallel terms. The tag terms (parity, hit, the line held by an upgrade
  // MSHR's buffer) come from the tag registers, the cacheability of the address (dc_en_i: the
  // cache enable and the memory attribute regions of the registered L1 address) in parallel with
  // them, and the LSU's late flags (live, PMP denial) and the enable enter the last two gates.
  // The keep attributes hold the parallel terms and the enable as nets of their own in the
  // netlist (make synth-unit IB_UNIT=ib_dcache IB_CFG=channel: the answer valid leaves at 985 ps
  // with them, at 1,033 ps without). A read that no live uop waits for is answered; one whose
  // address left AXI memory or is PMP-denied unless a parity error of the enabled cache holds it;
  // a hit of the enabled cache unless an upgrade MSHR's buffer holds its line.
  logic rd_first;  // a read in L1 that is not behind the pending read
  (* keep *)logic rv_tag_ok;  // ... with no parity error on a valid way of the set
  (* keep *)logic rv_hit;  // ... and a hit not held by an upgrade MSHR's buffer
  (* keep *)logic rv_en;  // the cache is enabled for the address
  logic rd_answer;

  assign rd_first = l1_read && !l1_read_behind;
  assign rv_tag_ok = rd_first && (way_perr == '0);
  assign rv_hit = rv_tag_ok && (way_hit != '0) && !(in_ms && ms_fb_line_i[in_ms_idx]);
  assign rv_en = dc_en_i;
  assign rd_answer = (rd_first && !rd_live_i)
                  || ((rv_tag_ok || (rd_first && !rv_en)) && (!l1_aximem || rd_deny_i))
                  || (rv_hit && rv_en);

  assign evict_valid_o = evict;
  assign evict_addr_o = evict_addr;
  assign evict_set_o = ev_par;
  assign walk_done_o = l1_walk && walk_adv;

  // Data RAM write of a store or SC hit.
  always_comb begin
    st_we_o = '0;
    if (wr_hit) st_we_o[hw][l1_half] = 1'b1;
  end

  // MSHR allocation and store merge.
  always_comb begin
    ms_alloc_o    = '0;
    ms_store_o    = '0;
    ms_snp_take_o = '0;
    if (l1_snp && !snp_keep_i && in_ms) ms_snp_take_o[in_ms_idx] = 1'b1;
    if (alloc || upg) ms_alloc_o[free_idx] = 1'b1;
    if (alloc_store) ms_store_o[free_idx] = 1'b1;
    if (merge) ms_store_o[in_ms_idx] = 1'b1;
  end

  // A refill fills the victim way; an upgrade keeps the Shared line's way (reserved by the
  // MSHR, so no refill takes it, and filled there if a snoop takes the line meanwhile).
  assign ms_line_o = l1_line;
  assign ms_way_o = upg ? hw : victim;
  assign ms_op_o         = upg ? ib_coh_pkg::COH_CLEAN_UNIQUE
                         : (alloc_unique ? ib_coh_pkg::COH_READ_UNIQUE
                                         : ib_coh_pkg::COH_READ_SHARED);
  assign ms_word_o = l1_addr_i[4:2];
  assign ms_user_o = l1_user_i;
  assign ms_store_row_o = l1_row;
  assign ms_store_be_o = l1_be_i;
  assign ms_store_data_o = l1_wdata_i;

  // Uncached path request.
  assign uc_addr_o = l1_addr_i;
  assign uc_be_o = l1_be_i;
  assign uc_data_o = l1_wdata_i;
  assign uc_user_o = l1_user_i;

  // Decisions for the controller.
  assign read_o = l1_read;
  assign read_behind_o = l1_read_behind;
  assign store_o = l1_store;
  assign store_behind_o = l1_store_behind;
  assign seq_o = l1_sq;
  assign copy_o = l1_copy;
  assign rsp_valid_o = rd_answer;
  assign rsp_o = l1_rsp;
  assign ld_resolve_o = ld_resolve;
  assign ld_to_wait_o = ld_to_wait;
  assign ld_to_ms_o = ld_to_ms;
  assign ld_to_uc_o = ld_to_uc;
  assign free_idx_o = free_idx;
  assign rd_ms_idx_o = in_ms ? in_ms_idx : free_idx;
  assign sq_resolve_o = sq_resolve;
  assign sq_rsp_o = sq_rsp;
  assign sq_to_wait_o = sq_to_wait;
  assign sq_to_ms_o = sq_to_ms;
  assign sq_to_wbb_o = sq_to_wbb;
  assign sq_to_amo_o = sq_to_amo;
  assign sr_to_wait_o = sr_to_wait;
  assign scrub_set_o = scrub_set;
  assign wr_hit_o = wr_hit;
  assign hit_word_o = hit_word;
  assign hit_way_o = hw;
  assign alloc_o = alloc;

  // Request fields the engine or the controller's pending registers use.
  logic unused_seq;
  assign unused_seq = ^{l1_seq_i.addr, l1_seq_i.amo_op, l1_seq_i.user, sr_resolve};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // At most one hit way.
  a_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (l1_read || l1_store || l1_sq) |-> $onehot0(
      way_hit
  ));
  // The flat read answer valid is the action's decision.
  a_rsp_valid_flat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_answer == l1_rsp_valid);
  // A line leaving the cache loads the evict line only when it is free.
  a_ev_load_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_load |-> el_free_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_lookup
