// ib_dcache_eng: maintenance engine of the D-cache.
// Function: owns stage L0 of the lookup pipeline for its operations, in priority: AMO result
//   write (the cycle after the AMO's lookup), a running fill or copy, a new victim copy (four
//   row reads into the write-back buffer), a new fill (four row writes of a completed MSHR,
//   SECDED-encoded, then its tag with parity and the line state: valid, unique unless granted
//   Shared, dirty when granted Modified or written; a failed fill only frees the MSHR; an
//   upgrade granted without data makes its line unique in one cycle), a scrub write of a
//   corrected word. An operation starts only while the lookup stage writes no data RAM. Also
//   holds the whole-cache walk (operation, set, way): it visits, in set order, only the sets
//   with work (a dirty way for a clean, a valid way for an invalidate or flush), every way of
//   each, found by a registered two-stage search of per-set summaries of the state flops; the
//   lookup stage runs its steps (walk_step_o, walk_done_i); a new request restarts the walk
//   with the stronger operation.
// Latency: fill four cycles (one for a failed fill or an upgrade); copy four cycles; scrub and
//   AMO one; a walk three cycles to its first set, two per step (more while a step waits).
// Handshakes: none of its own: requests from registered state of the MSHRs, the write-back
//   buffer and the lookup stage; fill_done_o and scrub_take_o one-cycle acknowledges.
module ib_dcache_eng
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg     = IbCfgDefault,
    localparam int unsigned Ways    = Cfg.DcacheWays,
    localparam int unsigned WayW    = (Cfg.DcacheWays > 2) ? 2 : 1,
    localparam int unsigned Mshrs   = Cfg.DcacheMshrs,
    localparam int unsigned Sets    = dc_sets(Cfg),
    localparam int unsigned IndexW  = dc_index_w(Cfg),
    localparam int unsigned TagW    = dc_tag_w(Cfg),
    localparam int unsigned TagEW   = TagW + 1,
    localparam int unsigned MsW     = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned SelW    = IndexW / 2,                       // set within a group
    localparam int unsigned GrpW    = IndexW - SelW,                    // group of sets
    localparam int unsigned Grps    = 2 ** GrpW,
    localparam int unsigned GrpSets = 2 ** SelW
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Lookup stage
    input  logic                                  l1_writes_i,
    output logic                                  busy_o,            // owns L0 in this cycle
    // AMO result write
    input  logic                                  amo_i,
    input  logic        [      31:0]              amo_old_i,
    input  logic        [      31:0]              amo_src_i,
    input  ib_amo_op_e                            amo_op_i,
    input  logic        [IndexW-1:0]              amo_index_i,
    input  logic        [DcRowW-1:0]              amo_row_i,
    input  logic                                  amo_half_i,
    input  logic        [       1:0]              amo_way_i,
    // Scrub write
    input  logic                                  scrub_i,
    input  logic        [IndexW-1:0]              scrub_index_i,
    input  logic        [DcRowW-1:0]              scrub_row_i,
    input  logic                                  scrub_half_i,
    input  logic        [       1:0]              scrub_way_i,
    input  logic        [      31:0]              scrub_word_i,
    output logic                                  scrub_take_o,
    output logic                                  scrub_cancel_o,
    // Victim copy (write-back buffer)
    input  logic                                  wb_copy_i,
    input  logic        [IndexW-1:0]              wb_copy_index_i,
    input  logic        [       1:0]              wb_copy_way_i,
    output logic                                  copy_o,            // L0 copy read this cycle
    output logic        [IndexW-1:0]              copy_index_o,
    output logic        [DcRowW-1:0]              copy_row_o,
    output logic        [       1:0]              copy_way_o,
    // Fills
    input  logic        [ Mshrs-1:0]              ms_fill_req_i,
    input  logic        [ Mshrs-1:0]              ms_fill_err_i,
    input  logic        [ Mshrs-1:0]              ms_has_store_i,
    input  logic        [ Mshrs-1:0]              ms_fill_upg_i,     // upgrade granted, no data
    input  logic        [ Mshrs-1:0]              ms_fill_shared_i,  // the fill is granted Shared
    input  logic        [ Mshrs-1:0][DcLineW-1:0] ms_line_i,
    input  logic        [ Mshrs-1:0][        1:0] ms_way_i,
    input  logic        [ Mshrs-1:0][       63:0] ms_fill_data_i,
    output logic        [DcRowW-1:0]              fill_row_o,
    output logic        [ Mshrs-1:0]              fill_done_o,
    // Array writes
    output logic        [  Ways-1:0]              tag_we_o,
    output logic        [IndexW-1:0]              tag_windex_o,
    output logic        [ TagEW-1:0]              tag_wdata_o,
    output logic        [  Ways-1:0][        1:0] data_we_o,
    output logic        [IndexW-1:0]              data_windex_o,
    output logic        [DcRowW-1:0]              data_wrow_o,
    output logic        [       1:0][DcCodeW-1:0] data_wdata_o,
    // State update port B
    output logic                                  b_en_o,
    output logic        [IndexW-1:0]              b_index_o,
    output logic        [       1:0]              b_way_o,
    output logic                                  b_valid_we_o,
    output logic                                  b_valid_o,
    output logic                                  b_unique_we_o,
    output logic                                  b_unique_o,
    output logic                                  b_dirty_we_o,
    output logic                                  b_dirty_o,
    output logic                                  b_touch_o,
    // Whole-cache walk
    input  logic                                  walk_start_i,
    input  dc_walk_op_e                           walk_op_i,
    input  logic                                  walk_go_i,         // a step entered L0
    input  logic                                  walk_done_i,       // the step finished in L1
    input  logic        [  Sets-1:0]              set_dirty_i,       // per set: a way is dirty
    input  logic        [  Sets-1:0]              set_valid_i,       // per set: a way is valid
    output logic                                  walk_active_o,
    output logic                                  walk_step_o,
    output logic        [IndexW-1:0]              walk_set_o,
    output logic        [       1:0]              walk_way_o,
    output dc_walk_op_e                           walk_op_o
);

  typedef enum logic [1:0] {
    EN_IDLE,
    EN_FILL,
    EN_COPY
  } eng_state_e;

  eng_state_e              state_q;
  logic       [DcRowW-1:0] row_q;
  logic       [   MsW-1:0] ms_q;
  logic                    copy_issued_q;

  // ---------------------------------------------------------------------------------------------
  // Start decisions (registered inputs and the lookup stage's registered kind)
  // ---------------------------------------------------------------------------------------------
  logic                    can_start;
  logic                    copy_go;
  logic                    fill_pick_valid;
  logic       [   MsW-1:0] fill_pick;
  logic                    fill_go;
  logic                    scrub_go;
  logic                    fill_on;
  logic       [   MsW-1:0] fill_ms;
  logic       [DcRowW-1:0] fill_row;
  logic                    fill_last;
  logic                    fill_skip;  // a failed fill or an upgrade: done in one cycle, no rows
  logic                    upg_done;  // an upgrade's line becomes unique

  always_comb begin
    fill_pick_valid = 1'b0;
    fill_pick       = '0;
    for (int i = Mshrs - 1; i >= 0; i--) begin
      if (ms_fill_req_i[i]) begin
        fill_pick_valid = 1'b1;
        fill_pick       = MsW'(i);
      end
    end
  end

  assign can_start = (state_q == EN_IDLE) && !amo_i && !l1_writes_i;
  assign copy_go   = can_start && wb_copy_i && !copy_issued_q;
  // A fill waits for every victim copy, so its victim way is read out before it is written.
  assign fill_go   = can_start && !copy_go && fill_pick_valid && !wb_copy_i;
  assign scrub_go  = can_start && !copy_go && !fill_go && scrub_i;

  assign busy_o    = amo_i || (state_q != EN_IDLE) || copy_go || fill_go || scrub_go;

  // Fill in progress (the first row in the cycle of fill_go).
  assign fill_skip = ms_fill_err_i[fill_pick] || ms_fill_upg_i[fill_pick];
  assign upg_done  = fill_go && ms_fill_upg_i[fill_pick] && !ms_fill_err_i[fill_pick];
  assign fill_on   = (fill_go && !fill_skip) || (state_q == EN_FILL);
  assign fill_ms   = (state_q == EN_FILL) ? ms_q : fill_pick;
  assign fill_row  = (state_q == EN_FILL) ? row_q : '0;
  assign fill_last = fill_on && (fill_row == DcRowW'(DcRows - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= EN_IDLE;
      row_q         <= '0;
      copy_issued_q <= 1'b0;
    end else begin
      if (copy_go) copy_issued_q <= 1'b1;
      else if (!wb_copy_i) copy_issued_q <= 1'b0;
      unique case (state_q)
        EN_IDLE: begin
          if (copy_go) begin
            state_q <= EN_COPY;
            row_q   <= DcRowW'(1);
          end else if (fill_go && !fill_skip) begin
            state_q <= EN_FILL;
            row_q   <= DcRowW'(1);
          end
        end
        default: begin
          row_q <= row_q + DcRowW'(1);
          if (row_q == DcRowW'(DcRows - 1)) state_q <= EN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_go) ms_q <= fill_pick;
  end

  // ---------------------------------------------------------------------------------------------
  // Copy reads
  // ---------------------------------------------------------------------------------------------
  assign copy_o       = copy_go || (state_q == EN_COPY);
  assign copy_index_o = wb_copy_index_i;
  assign copy_row_o   = (state_q == EN_COPY) ? row_q : '0;
  assign copy_way_o   = wb_copy_way_i;

  // ---------------------------------------------------------------------------------------------
  // Writes: fill rows, AMO result, scrub
  // ---------------------------------------------------------------------------------------------
  logic [       31:0] amo_new;
  logic [       31:0] enc_lo_data;
  logic [DcCodeW-1:0] enc_lo;
  logic [DcCodeW-1:0] enc_hi;
  logic [ IndexW-1:0] fill_index;
  logic [   TagW-1:0] fill_tag;

  ib_amo_alu u_amo_alu (
      .op_i    (amo_op_i),
      .old_i   (amo_old_i),
      .src_i   (amo_src_i),
      .result_o(amo_new)
  );

  assign fill_row_o = fill_row;
  assign fill_index = ms_line_i[fill_ms][IndexW-1:0];
  assign fill_tag   = ms_line_i[fill_ms][DcLineW-1:IndexW];

  always_comb begin
    enc_lo_data = ms_fill_data_i[fill_ms][31:0];
    if (amo_i) enc_lo_data = amo_new;
    else if (!fill_on) enc_lo_data = scrub_word_i;
  end

  ib_secded_enc u_enc_lo (
      .data_i(enc_lo_data),
      .code_o(enc_lo)
  );

  ib_secded_enc u_enc_hi (
      .data_i(ms_fill_data_i[fill_ms][63:32]),
      .code_o(enc_hi)
  );

  always_comb begin
    data_we_o     = '0;
    data_windex_o = fill_index;
    data_wrow_o   = fill_row;
    data_wdata_o  = {enc_hi, enc_lo};
    tag_we_o      = '0;
    tag_windex_o  = fill_index;
    tag_wdata_o   = {dc_parity(32'(fill_tag)), fill_tag};
    if (amo_i) begin
      data_we_o[amo_way_i][amo_half_i] = 1'b1;
      data_windex_o                    = amo_index_i;
      data_wrow_o                      = amo_row_i;
      data_wdata_o                     = {enc_lo, enc_lo};
    end else if (fill_on) begin
      data_we_o[ms_way_i[fill_ms]] = 2'b11;
      if (fill_last) tag_we_o[ms_way_i[fill_ms][WayW-1:0]] = 1'b1;
    end else if (scrub_go) begin
      data_we_o[scrub_way_i][scrub_half_i] = 1'b1;
      data_windex_o                        = scrub_index_i;
      data_wrow_o                          = scrub_row_i;
      data_wdata_o                         = {enc_lo, enc_lo};
    end
  end

  assign scrub_take_o   = scrub_go;
  assign scrub_cancel_o = amo_i || fill_on;

  // Fill done: after the last row, or at once for a failed fill or an upgrade.
  always_comb begin
    fill_done_o = '0;
    if (fill_last) fill_done_o[fill_ms] = 1'b1;
    if (fill_go && fill_skip) fill_done_o[fill_pick] = 1'b1;
  end

  // State update port B: the filled line becomes valid, unique unless granted Shared, dirty
  // when granted Modified or written (not when granted Shared: the MSHR keeps the stores for
  // the line's upgrade and writes them then); an upgraded line becomes unique (valid and dirty
  // kept: a Shared line is clean); an AMO's line (unique) becomes dirty. The AMO and a fill's start
  // never fall in one cycle (can_start), so fill_ms is the upgrade's MSHR in its cycle.
  always_comb begin
    b_en_o        = fill_last || amo_i || upg_done;
    b_index_o     = amo_i ? amo_index_i : fill_index;
    b_way_o       = amo_i ? amo_way_i : ms_way_i[fill_ms];
    b_valid_we_o  = fill_last;
    b_valid_o     = 1'b1;
    b_unique_we_o = fill_last || upg_done;
    b_unique_o    = upg_done || !ms_fill_shared_i[fill_ms];
    b_dirty_we_o  = !upg_done;
    b_dirty_o     = amo_i || (ms_has_store_i[fill_ms] && !ms_fill_shared_i[fill_ms]);
    b_touch_o     = 1'b0;  // the way was made most recently used at its allocation
  end

  // ---------------------------------------------------------------------------------------------
  // Whole-cache walk
  // ---------------------------------------------------------------------------------------------
  // The walk visits only the sets with work, in set order, and every way of each. Its next set
  // comes from a registered search of the per-set summaries: need_q (a dirty way for a clean, a
  // valid way otherwise; registered from the flops), then per group of GrpSets sets the first
  // set with work past the walk's set (grp_*_q, registered), then the first group with one
  // (combinational, into walk_set_q). The search result is used two cycles after the walk's
  // set (or its start) changed (srch_age_q): then need_q holds the flops of a cycle after the
  // start, with the walk's operation, and grp_*_q was computed from the current set. So every
  // set with work when the walk starts, or before the walk reaches it, is visited; a set that
  // gets work behind the walk's set is not (as for a walk of every set). A set left without work
  // since the search (a line written back or invalidated meanwhile) is visited at no cost but
  // its steps. Whoever needs no line dirty after the walk checks the dirty flops themselves
  // (the FENCE.I clean: any_dirty at its grant), so the walk's speed never decides correctness.
  // After the start the walk first seeks its first set (no step); a step of the last way of a
  // set whose search is not ready is repeated (a repeated step finds its work done).
  logic                               walk_active_q;
  dc_walk_op_e                        walk_op_q;
  logic        [IndexW-1:0]           walk_set_q;
  logic        [       1:0]           walk_way_q;
  logic                               walk_seek_q;  // looking for the walk's first set
  logic                               walk_inflight_q;
  logic                               walk_ignore_q;  // the step in flight belongs to a walk
                                                      // since restarted
  logic        [       1:0]           srch_age_q;  // cycles since the walk's set changed
  logic        [  Sets-1:0]           need_q;
  logic        [  Grps-1:0]           grp_any_q;
  logic        [  Grps-1:0][SelW-1:0] grp_first_q;
  logic                               walk_adv;
  logic                               way_last;
  logic                               srch_ok;
  logic                               seek_go;
  logic                               set_go;  // the set's last way done: next set or end
  logic                               set_change;
  logic                               nxt_found;
  logic        [IndexW-1:0]           nxt_set;

  assign walk_adv   = walk_done_i && !walk_ignore_q;
  assign way_last   = (walk_way_q == 2'(Ways - 1));
  assign srch_ok    = (srch_age_q == 2'd2) || (srch_age_q == 2'd3);
  assign seek_go    = walk_active_q && walk_seek_q && srch_ok && !walk_start_i;
  assign set_go     = walk_adv && way_last && srch_ok && !walk_start_i;
  assign set_change = walk_start_i || seek_go || set_go;

  // Search stage 1: work per set (registered from the flops).
  always_ff @(posedge clk_i) begin
    if (walk_active_q) need_q <= (walk_op_q == WALK_CLEAN) ? set_dirty_i : set_valid_i;
  end

  // Search stage 2: per group, the first set with work past the walk's set (from the first set
  // while the walk seeks).
  logic [GrpW-1:0] set_grp;
  logic [SelW-1:0] set_sel;

  assign set_grp = walk_set_q[IndexW-1:SelW];
  assign set_sel = walk_set_q[SelW-1:0];

  for (genvar g = 0; g < Grps; g++) begin : g_grp
    logic [GrpSets-1:0] mask;
    logic [GrpSets-1:0] cand;
    logic               any;
    logic [   SelW-1:0] first;
    logic               above;  // the group lies past the walk's set's group

    if (g == 0) begin : g_first
      assign above = 1'b0;
    end else begin : g_next
      assign above = (GrpW'(g) > set_grp);
    end

    always_comb begin
      mask = '0;
      if (walk_seek_q || above) begin
        mask = '1;
      end else if (GrpW'(g) == set_grp) begin
        for (int unsigned k = 0; k < GrpSets; k++) mask[k] = (SelW'(k) > set_sel);
      end
    end

    assign cand = need_q[g*GrpSets+:GrpSets] & mask;

    // The lowest candidate: its index is the count of zeros below it (0 when there is none).
    logic [SelW:0] first_cnt;
    logic          none;

    ib_lzc #(
        .Width   (GrpSets),
        .Trailing(1'b1)
    ) u_first (
        .in_i   (cand),
        .cnt_o  (first_cnt),
        .empty_o(none)
    );

    assign any   = !none;
    assign first = first_cnt[SelW-1:0];

    // The count's top bit is set only with none (a count of GrpSets).
    logic unused_cnt;
    assign unused_cnt = first_cnt[SelW];

    always_ff @(posedge clk_i) begin
      if (walk_active_q) begin
        grp_any_q[g]   <= any;
        grp_first_q[g] <= first;
      end
    end
  end

  // Search result: the first group with a set with work (nxt_set is valid with nxt_found).
  logic [  GrpW:0] grp_cnt;
  logic            grp_none;
  logic [GrpW-1:0] nxt_grp;

  ib_lzc #(
      .Width   (Grps),
      .Trailing(1'b1)
  ) u_grp (
      .in_i   (grp_any_q),
      .cnt_o  (grp_cnt),
      .empty_o(grp_none)
  );

  assign nxt_grp   = grp_cnt[GrpW-1:0];
  assign nxt_found = !grp_none;
  assign nxt_set   = {nxt_grp, grp_first_q[nxt_grp]};

  // The count's top bit is set only with grp_none (a count of Grps).
  logic unused_grp_cnt;
  assign unused_grp_cnt = grp_cnt[GrpW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q   <= 1'b0;
      walk_op_q       <= WALK_CLEAN;
      walk_set_q      <= '0;
      walk_way_q      <= '0;
      walk_seek_q     <= 1'b0;
      walk_inflight_q <= 1'b0;
      walk_ignore_q   <= 1'b0;
      srch_age_q      <= '0;
    end else begin
      walk_inflight_q <= walk_go_i;
      if (walk_done_i) walk_ignore_q <= 1'b0;
      if (set_change) srch_age_q <= '0;
      else if (srch_age_q != 2'd3) srch_age_q <= srch_age_q + 2'd1;
      if (walk_start_i) begin
        walk_active_q <= 1'b1;
        walk_op_q     <= (!walk_active_q || walk_op_q == walk_op_i) ? walk_op_i : WALK_FLUSH;
        walk_set_q    <= '0;
        walk_way_q    <= '0;
        walk_seek_q   <= 1'b1;
        walk_ignore_q <= walk_go_i || walk_inflight_q;
      end else if (seek_go || set_go) begin
        walk_seek_q <= 1'b0;
        walk_way_q  <= '0;
        if (nxt_found) walk_set_q <= nxt_set;
        else walk_active_q <= 1'b0;
      end else if (walk_adv && !way_last) begin
        walk_way_q <= walk_way_q + 2'd1;
      end
    end
  end

  assign walk_active_o = walk_active_q;
  assign walk_step_o   = walk_active_q && !walk_seek_q && !walk_inflight_q;
  assign walk_set_o    = walk_set_q;
  assign walk_way_o    = walk_way_q;
  assign walk_op_o     = walk_op_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_amo_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_i |-> state_q == EN_IDLE);
  a_fill_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == EN_FILL) |-> ms_fill_req_i[ms_q]);
  a_copy_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == EN_COPY) |-> wb_copy_i);
  // The walk moves forward only: its next set lies past its set, and no step runs while it
  // seeks its first set.
  a_walk_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    set_go && nxt_found |-> nxt_set > walk_set_q);
  a_walk_seek_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_seek_q |-> !walk_step_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_eng
