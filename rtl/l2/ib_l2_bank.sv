// ib_l2_bank: one bank of the L2 (doc/l2.rst, pipeline).
// Function: the lines whose address bit 5 equals Bank. A pass per cycle enters the pipeline:
//   P0 arbitration (fill, ready entries, scrub, tag read of the walker, then a new request
//   straight from its port) and tag read; P1 row decode (SECDED per way); P2 tag compare and
//   victim choice; P3 decision (ib_l2_dec), row write, data access, entry update, MSHR and
//   write-back entries; P4 data decode into the response queues of the cores (ib_l2_rspq) or
//   the write-back buffer, scrub of a corrected line. A new request takes a transaction-table
//   entry in the cycle it is accepted, whether or not its lookup starts in that cycle.
// Hazards: a pass waits at P0 while a pass of the same set is in P1 to P3 or its row write is
//   still registered (set interlock; the row is written the cycle after P3), so each row is
//   read after the previous write of it; data reads and writes are all issued at P3, in pass
//   order. A response slot of the core is reserved at P0 by a core's lookup.
// Latency: request to its decision 3 cycles, to its first response beat 5 cycles (hit).
// Structure: ib_l2_arb (P0), ib_l2_tag_dir, ib_l2_waysel (P2), ib_l2_dec (P3), ib_l2_data,
//   ib_l2_dchk (P4), ib_l2_ttab.
module ib_l2_bank
  import ib_pkg::*;
  import ib_coh_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    parameter  int unsigned Bank   = 0,
    parameter  ib_err_src_e ErrSrc = ESRC_DCACHE,
    localparam int unsigned Ways   = Cfg.L2Ways,
    localparam int unsigned IdxW   = l2_index_w(Cfg),
    localparam int unsigned TagW   = l2_tag_w(Cfg),
    localparam int unsigned N      = L2TtabEntries,
    localparam int unsigned NC     = L2Cores,
    localparam int unsigned NS     = NC + 1,                // requesters: cores, control
    localparam int unsigned WbW    = $clog2(L2WbbEntries),
    localparam int unsigned WayW   = $clog2(Cfg.L2Ways)
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    output logic init_busy_o,  // tag array being cleared
    // Requests: core 0, core 1, control
    input logic [NS-1:0] rq_valid_i,
    input l2_breq_t [NS-1:0] rq_i,
    output logic [NS-1:0] rq_ready_o,
    // MSHRs
    input logic mshr_avail_i,
    output logic mshr_alloc_o,
    output logic [31:0] mshr_addr_o,
    output logic [L2TtabW-1:0] mshr_idx_o,
    input logic fill_valid_i,
    input l2_fill_t fill_i,
    output logic fill_ready_o,
    // Write-back buffer
    input logic wbb_avail_i,
    output logic wbb_alloc_o,
    output logic [31:5] wbb_line_o,
    input logic [WbW-1:0] wbb_slot_i,
    output logic wbb_dvalid_o,
    output logic [WbW-1:0] wbb_dslot_o,
    output logic [L2LineW-1:0] wbb_dline_o,
    output logic wbb_dbad_o,
    input logic [L2WbbEntries-1:0] wbb_valid_i,
    input logic [L2WbbEntries-1:0][31:5] wbb_lines_i,
    // Snoops and answers, acknowledges, per core
    output logic [NC-1:0] sq_valid_o,
    output l2_snpq_t [NC-1:0] sq_o,
    input logic [NC-1:0] sq_gnt_i,
    input logic [NC-1:0] ans_valid_i,
    input l2_sans_t [NC-1:0] ans_i,
    input logic [NC-1:0] ack_valid_i,
    input logic [NC-1:0][L2ReqIdW-1:0] ack_id_i,
    output logic [NC-1:0] ack_hit_o,
    // Response beats per core
    output logic [NC-1:0] rb_valid_o,
    output l2_beat_t [NC-1:0] rb_o,
    input logic [NC-1:0] rb_ready_i,
    // Control walker: row reads and completions
    input logic tagrd_valid_i,
    input logic [IdxW-1:0] tagrd_set_i,
    output logic tagrd_ready_o,
    output logic tagrd_done_o,  // row of the read (P3)
    output logic [Ways-1:0] tagrd_vmask_o,
    output logic [Ways-1:0][TagW-1:0] tagrd_tag_o,
    output logic ctl_done_o,  // maintenance op ended
    // Error injection
    input logic inj_data_arm_i,
    input logic inj_tag_arm_i,
    input logic [IbEccWordW-1:0] inj_mask_i,
    output logic inj_data_done_o,
    output logic inj_tag_done_o,
    // Error events (tag/directory, data) and counters
    output logic [1:0] err_valid_o,
    output ib_err_event_t [1:0] err_o,
    output logic perf_lookup_o,
    output logic perf_hit_o,
    output logic perf_miss_o,
    output logic perf_snoop_o,
    output logic perf_back_inval_o,
    output logic perf_victim_wb_o,
    output logic perf_ecc_fix_o
);

  if (Ways > 8) begin : g_chk_ways
    $error("ib_l2_bank: L2Ways must be at most 8");
  end

  function automatic logic [IdxW-1:0] set_of(logic [31:5] line);
    return line[6+:IdxW];
  endfunction
  function automatic logic [TagW-1:0] tag_of(logic [31:5] line);
    return line[31-:TagW];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Transaction table
  // ---------------------------------------------------------------------------------------------
  l2_tt_t   [      N-1:0]              ent;
  logic     [      N-1:0][L2LineW-1:0] ebuf;
  logic                                alloc;
  logic     [L2TtabW-1:0]              alloc_idx;
  l2_breq_t                            alloc_req;
  logic                                alloc_go;
  logic                                alloc_wait;
  logic                                vict_lock;
  logic                                pick;
  logic     [L2TtabW-1:0]              pick_idx;
  logic                                fill_take;
  logic                                upd;
  l2_tt_t                              upd_ent;

  // Pipeline registers (declared here: the interlock and the table read them).
  logic                                p1_v_q;
  logic                                p2_v_q;
  logic                                p3_v_q;
  l2_pass_e                            p1_kind_q;
  l2_pass_e                            p2_kind_q;
  l2_pass_e                            p3_kind_q;
  logic     [L2TtabW-1:0]              p1_idx_q;
  logic     [L2TtabW-1:0]              p2_idx_q;
  logic     [L2TtabW-1:0]              p3_idx_q;
  logic     [       31:5]              p1_line_q;
  logic     [       31:5]              p2_line_q;
  logic     [       31:5]              p3_line_q;
  logic                                p1_ferr_q;
  logic                                p2_ferr_q;
  logic                                p3_ferr_q;

  ib_l2_ttab #(
      .Cfg(Cfg)
  ) u_ttab (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ent_o       (ent),
      .buf_o       (ebuf),
      .alloc_i     (alloc),
      .alloc_idx_i (alloc_idx),
      .alloc_req_i (alloc_req),
      .alloc_go_i  (alloc_go),
      .alloc_wait_o(alloc_wait),
      .vict_lock_o (vict_lock),
      .pick_i      (pick),
      .pick_idx_i  (pick_idx),
      .fill_i      (fill_take),
      .fill_idx_i  (fill_i.idx),
      .fill_data_i (fill_i.data),
      .upd_i       (upd),
      .upd_idx_i   (p3_idx_q),
      .upd_ent_i   (upd_ent),
      .sq_valid_o  (sq_valid_o),
      .sq_o        (sq_o),
      .sq_gnt_i    (sq_gnt_i),
      .ans_valid_i (ans_valid_i),
      .ans_i       (ans_i),
      .ack_valid_i (ack_valid_i),
      .ack_id_i    (ack_id_i),
      .ack_hit_o   (ack_hit_o)
  );

  // ---------------------------------------------------------------------------------------------
  // P0: interlock, credits, arbitration (ib_l2_arb)
  // ---------------------------------------------------------------------------------------------
  logic      [     NC-1:0]           credit_give;
  logic      [     NC-1:0]           rq_free;  // a queue slot was freed by its last beat
  logic                              init_busy;
  logic                              scrub_v_q;  // a corrected line waits for its scrub pass
  logic      [   IdxW-1:0]           scrub_set_q;
  logic      [        2:0]           scrub_way_q;
  logic      [L2LineW-1:0]           scrub_line_q;
  logic                              roww_q;  // a row write is registered
  logic      [   IdxW-1:0]           roww_set_q;
  logic      [   Ways-1:0][TagW-1:0] roww_tag_q;
  l2_state_t [   Ways-1:0]           roww_st_q;
  logic                              p3_hold_v;  // the lookup in P3 may take p3_hold_line
  logic      [       31:5]           p3_hold_line;  // as its victim
  logic                              p0_v;
  l2_pass_e                          p0_kind;
  logic      [L2TtabW-1:0]           p0_idx;
  logic      [       31:5]           p0_line;
  logic      [   IdxW-1:0]           p0_set;
  logic      [   IdxW-1:0]           s3;

  assign s3 = set_of(p3_line_q);

  ib_l2_arb #(
      .Cfg (Cfg),
      .Bank(Bank)
  ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_busy_i   (init_busy),
      .p1_v_i        (p1_v_q),
      .p1_line_i     (p1_line_q),
      .p2_v_i        (p2_v_q),
      .p2_line_i     (p2_line_q),
      .p3_v_i        (p3_v_q),
      .p3_line_i     (p3_line_q),
      .roww_v_i      (roww_q),
      .roww_set_i    (roww_set_q),
      .ent_i         (ent),
      .alloc_wait_i  (alloc_wait),
      .vict_lock_i   (vict_lock),
      .p3_hold_v_i   (p3_hold_v),
      .p3_hold_line_i(p3_hold_line),
      .rq_valid_i    (rq_valid_i),
      .rq_i          (rq_i),
      .rq_ready_o    (rq_ready_o),
      .alloc_o       (alloc),
      .alloc_idx_o   (alloc_idx),
      .alloc_req_o   (alloc_req),
      .alloc_go_o    (alloc_go),
      .fill_valid_i  (fill_valid_i),
      .fill_idx_i    (fill_i.idx),
      .fill_ready_o  (fill_take),
      .scrub_v_i     (scrub_v_q),
      .scrub_set_i   (scrub_set_q),
      .tagrd_valid_i (tagrd_valid_i),
      .tagrd_set_i   (tagrd_set_i),
      .tagrd_ready_o (tagrd_ready_o),
      .p0_v_o        (p0_v),
      .p0_kind_o     (p0_kind),
      .p0_idx_o      (p0_idx),
      .p0_line_o     (p0_line),
      .p0_set_o      (p0_set),
      .pick_o        (pick),
      .pick_idx_o    (pick_idx),
      .credit_give_i (credit_give),
      .rq_free_i     (rq_free)
  );

  assign fill_ready_o = fill_take;

  // ---------------------------------------------------------------------------------------------
  // Tag array (read at P0, decoded at P1, registered into P2; written at P3)
  // ---------------------------------------------------------------------------------------------
  logic      [Ways-1:0][TagW-1:0] rd_tag;
  l2_state_t [Ways-1:0]           rd_st;
  logic      [Ways-1:0]           rd_sgl;
  logic      [Ways-1:0]           rd_dbl;
  logic      [Ways-1:0][     6:0] rd_syn;
  logic                           row_we;
  logic      [Ways-1:0][TagW-1:0] row_tag;
  l2_state_t [Ways-1:0]           row_st;

  ib_l2_tag_dir #(
      .Cfg(Cfg)
  ) u_tag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_busy_o(init_busy),
      .re_i       (p0_v),
      .raddr_i    (p0_set),
      .rtag_o     (rd_tag),
      .rstate_o   (rd_st),
      .rsingle_o  (rd_sgl),
      .rdouble_o  (rd_dbl),
      .rsyn_o     (rd_syn),
      .we_i       (roww_q),
      .waddr_i    (roww_set_q),
      .wtag_i     (roww_tag_q),
      .wstate_i   (roww_st_q),
      .inj_arm_i  (inj_tag_arm_i),
      .inj_mask_i (inj_mask_i),
      .inj_done_o (inj_tag_done_o)
  );

  assign init_busy_o = init_busy;

  // Row write register: the decision's row is encoded and written in the cycle after P3.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) roww_q <= 1'b0;
    else roww_q <= row_we;
  end

  always_ff @(posedge clk_i) begin
    if (row_we) begin
      roww_set_q <= s3;
      roww_tag_q <= row_tag;
      roww_st_q  <= row_st;
    end
  end

  // Tag events name the way (the syndromes of the row are not reported).
  logic unused_syn;
  assign unused_syn = ^rd_syn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_v_q <= 1'b0;
      p2_v_q <= 1'b0;
      p3_v_q <= 1'b0;
    end else begin
      p1_v_q <= p0_v;
      p2_v_q <= p1_v_q;
      p3_v_q <= p2_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p0_v) begin
      p1_kind_q <= p0_kind;
      p1_idx_q  <= p0_idx;
      p1_line_q <= p0_line;
      p1_ferr_q <= fill_i.err;
    end
    if (p1_v_q) begin
      p2_kind_q <= p1_kind_q;
      p2_idx_q  <= p1_idx_q;
      p2_line_q <= p1_line_q;
      p2_ferr_q <= p1_ferr_q;
    end
    if (p2_v_q) begin
      p3_kind_q <= p2_kind_q;
      p3_idx_q  <= p2_idx_q;
      p3_line_q <= p2_line_q;
      p3_ferr_q <= p2_ferr_q;
    end
  end

  // P1 -> P2: the decoded row.
  logic      [Ways-1:0][TagW-1:0] p2_tag_q;
  l2_state_t [Ways-1:0]           p2_st_q;
  logic      [Ways-1:0]           p2_sgl_q;
  logic      [Ways-1:0]           p2_dbl_q;

  always_ff @(posedge clk_i) begin
    if (p1_v_q) begin
      p2_tag_q <= rd_tag;
      p2_st_q  <= rd_st;
      p2_sgl_q <= rd_sgl;
      p2_dbl_q <= rd_dbl;
    end
  end

  // Tag and directory error event (P2, registered).
  ib_err_event_t tag_ev_q;
  logic          tag_ev_v_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tag_ev_v_q <= 1'b0;
    else tag_ev_v_q <= p1_v_q && ((rd_sgl | rd_dbl) != '0);
  end
  always_ff @(posedge clk_i) begin
    if (p1_v_q && ((rd_sgl | rd_dbl) != '0)) begin
      tag_ev_q.src       <= ErrSrc;
      tag_ev_q.kind      <= (rd_dbl != '0) ? EKIND_ECC_DOUBLE : EKIND_ECC_SINGLE;
      tag_ev_q.cls       <= (rd_dbl != '0) ? ECLS_FATAL : ECLS_CORRECTED;
      tag_ev_q.requester <= EREQ_CORE_A;
      tag_ev_q.addr      <= {p1_line_q, 5'b0};
      tag_ev_q.syndrome  <= '0;
      for (int w = Ways - 1; w >= 0; w--) begin
        if (rd_sgl[w] || rd_dbl[w]) tag_ev_q.syndrome <= 7'(w);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // P2: tag compare, busy ways, victim choice (registered into P3)
  // ---------------------------------------------------------------------------------------------
  logic      [Ways-1:0][TagW-1:0] p3_tag_q;
  l2_state_t [Ways-1:0]           p3_st_q;
  logic      [Ways-1:0]           p3_dbl_q;
  logic                           p3_sgl_q;
  logic      [Ways-1:0]           p3_hitv_q;
  logic                           p3_vc_v_q;
  logic      [     2:0]           p3_vc_way_q;

  logic      [Ways-1:0]           hitv;
  logic                           vc_v;
  logic      [     2:0]           vc_way;

  ib_l2_waysel #(
      .Cfg(Cfg)
  ) u_waysel (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (p2_v_q),
      .line_i    (p2_line_q),
      .tag_i     (p2_tag_q),
      .st_i      (p2_st_q),
      .dbl_i     (p2_dbl_q),
      .ent_i     (ent),
      .advance_i (p3_v_q && (p3_kind_q == PK_LOOKUP) && (p3_hitv_q == '0)),
      .hitv_o    (hitv),
      .vc_valid_o(vc_v),
      .vc_way_o  (vc_way)
  );

  always_ff @(posedge clk_i) begin
    if (p2_v_q) begin
      p3_tag_q    <= p2_tag_q;
      p3_st_q     <= p2_st_q;
      p3_dbl_q    <= p2_dbl_q;
      p3_sgl_q    <= (p2_sgl_q != '0);
      p3_hitv_q   <= hitv;
      p3_vc_v_q   <= vc_v;
      p3_vc_way_q <= vc_way;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // P3: decision, row write, data access, entry update
  // ---------------------------------------------------------------------------------------------
  l2_tt_t               e3;
  logic          [ 2:0] vw3;
  logic          [31:5] vline3;
  logic                 vict_conf;
  logic                 wbb_conf;
  logic                 d_req;
  logic                 d_we;
  logic          [ 2:0] d_way;
  logic                 d_dirty;
  logic                 rsp;
  coh_rsp_kind_e        rsp_kind;
  coh_grant_e           rsp_grant;
  coh_resp_e            rsp_resp;
  logic                 rel_credit;
  logic                 to_wbb;
  logic                 wbb_alloc;
  logic          [31:5] wbb_line;
  logic                 mshr_alloc;
  logic                 ctl_done;
  logic                 hit3;
  logic                 miss3;
  logic                 binv3;
  logic                 vwb3;
  logic                 dec_row_we;
  logic                 is_entry_pass;

  assign e3            = ent[p3_idx_q];
  assign is_entry_pass = p3_kind_q inside {PK_LOOKUP, PK_SNPINST, PK_FILL};
  assign vw3           = e3.vict_valid ? e3.vict_way : p3_vc_way_q;
  assign vline3        = {p3_tag_q[vw3], p3_line_q[5+L2BankW+IdxW-1:5]};

  // The victim's line must not belong to another entry (it could be between its passes); the
  // line to write back must not be in the write-back buffer already (two writes of a line
  // with different IDs could reach memory in either order).
  always_comb begin
    vict_conf = 1'b0;
    for (int unsigned j = 0; j < N; j++) begin
      if ((L2TtabW'(j) != p3_idx_q) && (ent[j].st != TT_FREE) &&
          ((ent[j].addr[31:5] == vline3) || (ent[j].vict_valid && (ent[j].vict_line == vline3))))
      begin
        vict_conf = 1'b1;
      end
    end
    wbb_conf = 1'b0;
    for (int unsigned w = 0; w < L2WbbEntries; w++) begin
      if (wbb_valid_i[w] && (wbb_lines_i[w] == ((e3.src == L2SrcCtl) ? p3_line_q : vline3))) begin
        wbb_conf = 1'b1;
      end
    end
  end

  ib_l2_dec #(
      .Cfg(Cfg)
  ) u_dec (
      .valid_i     (p3_v_q),
      .kind_i      (p3_kind_q),
      .ent_i       (e3),
      .fill_err_i  (p3_ferr_q),
      .tag_i       (p3_tag_q),
      .st_i        (p3_st_q),
      .dbl_i       (p3_dbl_q),
      .sgl_i       (p3_sgl_q),
      .ptag_i      (tag_of(p3_line_q)),
      .hitv_i      (p3_hitv_q),
      .vc_valid_i  (p3_vc_v_q),
      .vc_way_i    (p3_vc_way_q),
      .vict_conf_i (vict_conf),
      .mshr_avail_i(mshr_avail_i),
      .wbb_avail_i (wbb_avail_i),
      .wbb_conf_i  (wbb_conf),
      .ent_o       (upd_ent),
      .row_we_o    (dec_row_we),
      .row_tag_o   (row_tag),
      .row_st_o    (row_st),
      .d_req_o     (d_req),
      .d_we_o      (d_we),
      .d_way_o     (d_way),
      .d_dirty_o   (d_dirty),
      .rsp_o       (rsp),
      .rsp_kind_o  (rsp_kind),
      .rsp_grant_o (rsp_grant),
      .rsp_resp_o  (rsp_resp),
      .rel_credit_o(rel_credit),
      .to_wbb_o    (to_wbb),
      .wbb_alloc_o (wbb_alloc),
      .wbb_line_o  (wbb_line),
      .mshr_alloc_o(mshr_alloc),
      .ctl_done_o  (ctl_done),
      .hit_o       (hit3),
      .miss_o      (miss3),
      .back_inval_o(binv3),
      .victim_wb_o (vwb3)
  );

  assign row_we       = p3_v_q && dec_row_we;
  assign upd          = p3_v_q && is_entry_pass;
  assign mshr_alloc_o = p3_v_q && (p3_kind_q == PK_LOOKUP) && mshr_alloc;
  assign mshr_addr_o  = e3.addr;
  assign mshr_idx_o   = p3_idx_q;
  assign wbb_alloc_o  = p3_v_q && (p3_kind_q == PK_LOOKUP) && wbb_alloc;
  assign wbb_line_o   = wbb_line;
  assign ctl_done_o   = p3_v_q && (p3_kind_q == PK_LOOKUP) && ctl_done;
  assign tagrd_done_o = p3_v_q && (p3_kind_q == PK_TAGRD);
  assign tagrd_tag_o  = p3_tag_q;
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      tagrd_vmask_o[w] = p3_st_q[w].valid && !p3_dbl_q[w];
    end
  end

  always_comb begin
    credit_give = '0;
    if (p3_v_q && (p3_kind_q == PK_LOOKUP) && rel_credit && (e3.src != L2SrcCtl)) begin
      credit_give[e3.src[0]] = 1'b1;
    end
  end

  // A lookup that may take the requested line as its victim holds new requests for it.
  assign p3_hold_v    = p3_v_q && (p3_kind_q == PK_LOOKUP) && (p3_hitv_q == '0) && p3_vc_v_q;
  assign p3_hold_line = {p3_tag_q[p3_vc_way_q], p3_line_q[5+L2BankW+IdxW-1:5]};

  // Data array: every access is issued here.
  logic               da_req;
  logic               da_we;
  logic [        2:0] da_way;
  logic [L2LineW-1:0] da_wline;
  logic               scrub_pass;
  logic [L2LineW-1:0] rline;
  logic [L2Words-1:0] rsgl;
  logic [L2Words-1:0] rdbl;
  logic [        6:0] rsyn;

  assign scrub_pass = p3_v_q && (p3_kind_q == PK_SCRUB) && scrub_v_q;
  assign da_req     = (p3_v_q && is_entry_pass && d_req) || scrub_pass;
  assign da_we      = scrub_pass || d_we;
  assign da_way     = scrub_pass ? scrub_way_q : d_way;
  assign da_wline   = scrub_pass ? scrub_line_q : ebuf[p3_idx_q];

  ib_l2_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (da_req),
      .we_i      (da_we),
      .addr_i    ({s3, da_way[$clog2(Ways)-1:0]}),
      .wline_i   (da_wline),
      .rline_o   (rline),
      .rsingle_o (rsgl),
      .rdouble_o (rdbl),
      .rsyn_o    (rsyn),
      .inj_arm_i (inj_data_arm_i),
      .inj_mask_i(inj_mask_i),
      .inj_done_o(inj_data_done_o)
  );

  // ---------------------------------------------------------------------------------------------
  // P4: data check, responses, write-back data, scrub (ib_l2_dchk)
  // ---------------------------------------------------------------------------------------------
  l2_rsp_t       p3_rsp_info;
  ib_err_event_t data_ev;
  logic          data_ev_v;

  always_comb begin
    p3_rsp_info       = '0;
    p3_rsp_info.kind  = rsp_kind;
    p3_rsp_info.id    = e3.id;
    p3_rsp_info.resp  = rsp_resp;
    p3_rsp_info.grant = rsp_grant;
    p3_rsp_info.crit  = l2_beat_of(Cfg, e3.addr[4:0]);
  end

  ib_l2_dchk #(
      .Cfg   (Cfg),
      .ErrSrc(ErrSrc)
  ) u_dchk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .p3_v_i(p3_v_q),
      .rsp_i(p3_v_q && (p3_kind_q == PK_LOOKUP) && rsp),
      .dread_i(da_req && !da_we),
      .to_wbb_i(p3_v_q && (p3_kind_q == PK_LOOKUP) && to_wbb),
      .src_i(e3.src),
      .rsp_info_i(p3_rsp_info),
      .slot_i(wbb_slot_i),
      .set_i(s3),
      .way_i(da_way),
      .keep_i(row_st[da_way[WayW-1:0]].valid),
      .dirty_i(d_dirty),
      .line_i(((p3_kind_q == PK_LOOKUP) && to_wbb && (e3.src != L2SrcCtl)) ? vline3 : p3_line_q),
      .rline_i(rline),
      .rsgl_i(rsgl),
      .rdbl_i(rdbl),
      .rsyn_i(rsyn),
      .rb_valid_o(rb_valid_o),
      .rb_o(rb_o),
      .rb_ready_i(rb_ready_i),
      .rq_free_o(rq_free),
      .wbb_dvalid_o(wbb_dvalid_o),
      .wbb_dslot_o(wbb_dslot_o),
      .wbb_dline_o(wbb_dline_o),
      .wbb_dbad_o(wbb_dbad_o),
      .scrub_done_i(p3_v_q && (p3_kind_q == PK_SCRUB)),
      .scrub_wr_i(da_req && da_we && !scrub_pass),
      .scrub_v_o(scrub_v_q),
      .scrub_set_o(scrub_set_q),
      .scrub_way_o(scrub_way_q),
      .scrub_line_o(scrub_line_q),
      .ev_valid_o(data_ev_v),
      .ev_o(data_ev)
  );

  assign err_valid_o = {data_ev_v, tag_ev_v_q};
  assign err_o = {data_ev, tag_ev_q};

  assign perf_lookup_o = p3_v_q && (p3_kind_q == PK_LOOKUP) && (e3.src != L2SrcCtl);
  assign perf_hit_o = p3_v_q && (p3_kind_q == PK_LOOKUP) && hit3;
  assign perf_miss_o = mshr_alloc_o && miss3;
  assign perf_snoop_o = (sq_gnt_i != '0);
  assign perf_back_inval_o = p3_v_q && (p3_kind_q == PK_LOOKUP) && binv3;
  assign perf_victim_wb_o = p3_v_q && (p3_kind_q == PK_LOOKUP) && vwb3;
  assign perf_ecc_fix_o    = (tag_ev_v_q && (tag_ev_q.kind == EKIND_ECC_SINGLE)) ||
                             (data_ev_v && (data_ev.kind == EKIND_ECC_SINGLE));

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_mshr_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_alloc_o |-> mshr_avail_i)
  else $error("ib_l2_bank: MSHR taken while none is available");
  a_wbb_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbb_alloc_o |-> wbb_avail_i)
  else $error("ib_l2_bank: write-back entry taken while none is available");
  a_fill_hit_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   p3_v_q && (p3_kind_q == PK_FILL) |-> p3_st_q[e3.way].pend &&
                   p3_tag_q[e3.way] == tag_of(
      p3_line_q
  ))
  else $error("ib_l2_bank: fill of a way that is not pending for the line");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_bank
