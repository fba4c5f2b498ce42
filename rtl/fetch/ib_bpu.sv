// ib_bpu: branch prediction of one fetch segment per cycle (F1) from the BTB, the gshare table
// and the return stack; speculative global history and return-stack pointer with their restore;
// training from EX resolutions.
// Lookup (combinational in F1): the first BTB hit at or after the start halfword is the predicted
// control transfer (taken: jump, call, return, or a branch whose counter says taken). Taken ends
// the segment there; a not-taken branch ends it only when another hit follows in the block (the
// next lookup starts after it). Outputs: segment descriptor (with the history and pointer
// checkpoint at its start) and the next PC. State is updated only on lk_fire_i (request granted).
// Restore (same cycle, before the lookup): commit redirect > EX mispredict > DE redirect > fetch
// restart. A commit redirect drops every younger instruction, so an EX or DE restore of the same
// cycle belongs to the wrong path and is ignored.
// Training: bp_update is registered here and written into gshare and BTB one cycle later.
module ib_bpu
  import ib_pkg::*;
  import ib_fetch_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Lookup (F1)
    input  logic          [  FeHwPcW-1:0] lk_pc_i,                 // fetch pc[31:1]
    input  logic                          lk_suppress_i,           // no prediction (after a repair)
    input  logic                          lk_fire_i,               // request granted
    output ib_fe_seg_t                    lk_seg_o,                // segment descriptor
    output logic          [  FeHwPcW-1:0] lk_next_pc_o,            // next pc[31:1] after a grant
    // Resolution from EX (registered there; mispredict restores in the same cycle)
    input  logic                          bp_update_valid_i,
    input  ib_bp_update_t                 bp_update_i,
    // DE redirect restore: checkpoint of the jump that decode took, push for a call
    input  logic                          de_restore_valid_i,
    input  logic          [ IbGhistW-1:0] de_restore_ghist_i,
    input  logic          [IbRasPtrW-1:0] de_restore_ras_ptr_i,
    input  logic                          de_restore_push_i,
    input  logic          [  FeHwPcW-1:0] de_restore_push_addr_i,
    // Restore of a fetch restart (repair or replay)
    input  logic                          rp_valid_i,
    input  logic          [ IbGhistW-1:0] rp_ghist_i,
    input  logic          [IbRasPtrW-1:0] rp_ras_ptr_i,
    // Commit redirect (trap, interrupt, return, refetch) with the checkpoint of the instruction
    // at which execution restarts, when WB held one
    input  logic                          cm_redirect_i,
    input  logic                          cm_ckpt_valid_i,
    input  logic          [ IbGhistW-1:0] cm_ghist_i,
    input  logic          [IbRasPtrW-1:0] cm_ras_ptr_i,
    // Invalidation of the BTB entry that made an inconsistent prediction
    input  logic                          inv_valid_i,
    input  logic          [  FeHwPcW-1:0] inv_pc_i,                // halfword that carried it
    input  logic          [   FeWayW-1:0] inv_way_i
);

  localparam int unsigned Ways = Cfg.BtbWays;
  localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned GhW = $clog2(Cfg.GshareEntries);  // history length = index width
  localparam int unsigned RowW = GhW - 2;

  // -----------------------------------------------------------------------------------------
  // Global history: restore, then speculative shift on grant
  // -----------------------------------------------------------------------------------------
  logic           ex_restore;
  logic [GhW-1:0] ghist_q;
  logic [GhW-1:0] ghist_cur;  // history of this cycle's lookup
  logic [GhW-1:0] ghist_d;
  logic [GhW-1:0] ex_ghist;  // checkpoint of the mispredicted instruction, corrected

  logic           cm_restore;

  assign cm_restore = cm_redirect_i && cm_ckpt_valid_i;
  assign ex_restore = bp_update_valid_i && bp_update_i.mispredict && !cm_redirect_i;

  always_comb begin
    ex_ghist = bp_update_i.bp.ghist[GhW-1:0];
    if (bp_update_i.cf_type == CF_BRANCH) begin
      ex_ghist = {bp_update_i.bp.ghist[GhW-2:0], bp_update_i.taken};
    end
  end

  always_comb begin
    if (cm_restore) begin
      ghist_cur = cm_ghist_i[GhW-1:0];
    end else if (ex_restore) begin
      ghist_cur = ex_ghist;
    end else if (de_restore_valid_i && !cm_redirect_i) begin
      ghist_cur = de_restore_ghist_i[GhW-1:0];
    end else if (rp_valid_i) begin
      ghist_cur = rp_ghist_i[GhW-1:0];
    end else begin
      ghist_cur = ghist_q;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Return stack restore
  // -----------------------------------------------------------------------------------------
  logic                 ras_rs_valid;
  logic [IbRasPtrW-1:0] ras_rs_ptr;
  logic                 ras_rs_push;
  logic                 ras_rs_pop;
  logic [  FeHwPcW-1:0] ras_rs_addr;
  logic [  FeHwPcW-1:0] ex_ret_addr;  // pc + 2 or 4 of the mispredicted call
  logic                 ras_sp_push;
  logic                 ras_sp_pop;
  logic [  FeHwPcW-1:0] ras_sp_addr;
  logic [IbRasPtrW-1:0] ras_ptr;
  logic [  FeHwPcW-1:0] ras_top;

  assign ex_ret_addr = bp_update_i.pc[31:1] + (bp_update_i.is_rvc ? FeHwPcW'(1) : FeHwPcW'(2));

  always_comb begin
    ras_rs_valid = 1'b0;
    ras_rs_ptr   = rp_ras_ptr_i;
    ras_rs_push  = 1'b0;
    ras_rs_pop   = 1'b0;
    ras_rs_addr  = de_restore_push_addr_i;
    if (cm_restore) begin
      ras_rs_valid = 1'b1;
      ras_rs_ptr   = cm_ras_ptr_i;
    end else if (ex_restore) begin
      ras_rs_valid = 1'b1;
      ras_rs_ptr   = bp_update_i.bp.ras_ptr;
      ras_rs_push  = (bp_update_i.cf_type == CF_CALL);
      ras_rs_pop   = (bp_update_i.cf_type == CF_RET);
      ras_rs_addr  = ex_ret_addr;
    end else if (de_restore_valid_i && !cm_redirect_i) begin
      ras_rs_valid = 1'b1;
      ras_rs_ptr   = de_restore_ras_ptr_i;
      ras_rs_push  = de_restore_push_i;
    end else if (rp_valid_i) begin
      ras_rs_valid = 1'b1;
    end
  end

  ib_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rs_valid_i    (ras_rs_valid),
      .rs_ptr_i      (ras_rs_ptr),
      .rs_push_i     (ras_rs_push),
      .rs_pop_i      (ras_rs_pop),
      .rs_push_addr_i(ras_rs_addr),
      .sp_push_i     (ras_sp_push),
      .sp_pop_i      (ras_sp_pop),
      .sp_push_addr_i(ras_sp_addr),
      .ptr_o         (ras_ptr),
      .top_o         (ras_top)
  );

  // -----------------------------------------------------------------------------------------
  // Training stage: the resolution registered once more
  // -----------------------------------------------------------------------------------------
  logic                      tr_valid_q;
  logic        [FeHwPcW-1:0] tr_pc_q;  // last halfword of the control transfer, pc[31:1]
  ib_cf_type_e               tr_type_q;
  logic                      tr_taken_q;
  logic        [FeHwPcW-1:0] tr_target_q;
  logic        [    GhW-1:0] tr_ghist_q;
  logic        [    GhW-1:0] tr_idx;  // gshare index

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tr_valid_q <= 1'b0;
    end else begin
      tr_valid_q <= bp_update_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bp_update_valid_i) begin
      tr_pc_q     <= bp_update_i.pc[31:1] + (bp_update_i.is_rvc ? FeHwPcW'(0) : FeHwPcW'(1));
      tr_type_q   <= bp_update_i.cf_type;
      tr_taken_q  <= bp_update_i.taken;
      tr_target_q <= bp_update_i.target[31:1];
      tr_ghist_q  <= bp_update_i.bp.ghist[GhW-1:0];
    end
  end

  assign tr_idx = tr_pc_q[GhW-1:0] ^ tr_ghist_q;

  // -----------------------------------------------------------------------------------------
  // Tables
  // -----------------------------------------------------------------------------------------
  logic        [FeBlockW-1:0]              lk_block;
  logic        [         1:0]              lk_start;
  logic        [    Ways-1:0]              btb_hit;
  logic        [    Ways-1:0][        1:0] btb_off;
  ib_cf_type_e [    Ways-1:0]              btb_type;
  logic        [    Ways-1:0][FeHwPcW-1:0] btb_target;
  logic        [    RowW-1:0]              gs_row;
  logic        [         3:0][        1:0] gs_ctr;

  assign lk_block = lk_pc_i[FeHwPcW-1:2];
  assign lk_start = lk_pc_i[1:0];
  assign gs_row   = lk_block[RowW-1:0] ^ ghist_cur[GhW-1:2];

  ib_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lk_block_i (lk_block),
      .lk_hit_o   (btb_hit),
      .lk_off_o   (btb_off),
      .lk_type_o  (btb_type),
      .lk_target_o(btb_target),
      .tr_valid_i (tr_valid_q),
      .tr_pc_i    (tr_pc_q),
      .tr_taken_i (tr_taken_q),
      .tr_type_i  (tr_type_q),
      .tr_target_i(tr_target_q),
      .inv_valid_i(inv_valid_i),
      .inv_pc_i   (inv_pc_i),
      .inv_way_i  (inv_way_i)
  );

  ib_gshare #(
      .Cfg(Cfg)
  ) u_gshare (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lk_row_i  (gs_row),
      .lk_ctr_o  (gs_ctr),
      .tr_valid_i(tr_valid_q && (tr_type_q == CF_BRANCH)),
      .tr_idx_i  (tr_idx),
      .tr_taken_i(tr_taken_q)
  );

  // -----------------------------------------------------------------------------------------
  // Segment prediction
  // -----------------------------------------------------------------------------------------
  logic        [         3:0] hit_at;  // a counted hit ends on halfword o
  logic                       pred_valid;
  logic        [         1:0] first_off;  // offset of the first hit
  logic        [    Ways-1:0] way_sel;  // one-hot way of the first hit
  logic        [    WayW-1:0] way_idx;
  ib_cf_type_e                sel_type;
  logic        [ FeHwPcW-1:0] sel_target;
  logic                       sel_dir;  // gshare direction of the first hit
  logic                       pred_taken;
  logic                       later_hit;  // another counted hit after the first
  logic                       split;  // not-taken branch followed by another hit: end here
  logic        [ FeHwPcW-1:0] pred_target;
  logic        [FeBlockW-1:0] seq_block;  // next block
  logic        [ FeHwPcW-1:0] after_first;  // halfword after the first hit

  always_comb begin
    for (int unsigned o = 0; o < 4; o++) begin
      hit_at[o] = 1'b0;
      for (int unsigned w = 0; w < Ways; w++) begin
        if (btb_hit[w] && (btb_off[w] == 2'(o))) begin
          hit_at[o] = 1'b1;
        end
      end
      if (2'(o) < lk_start || lk_suppress_i) begin
        hit_at[o] = 1'b0;
      end
    end
  end

  always_comb begin
    pred_valid = 1'b0;
    first_off  = 2'd3;
    for (int o = 3; o >= 0; o--) begin
      if (hit_at[o]) begin
        pred_valid = 1'b1;
        first_off  = 2'(o);
      end
    end
  end

  always_comb begin
    later_hit = 1'b0;
    for (int unsigned o = 1; o < 4; o++) begin
      if (hit_at[o] && 2'(o) > first_off) begin
        later_hit = 1'b1;
      end
    end
  end

  // Lowest way whose entry is the first hit.
  always_comb begin
    way_sel = '0;
    way_idx = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (btb_hit[w] && btb_off[w] == first_off) begin
        way_sel    = '0;
        way_sel[w] = 1'b1;
        way_idx    = WayW'(w);
      end
    end
  end

  always_comb begin
    sel_type   = CF_BRANCH;
    sel_target = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (way_sel[w]) begin
        sel_type   = btb_type[w];
        sel_target = btb_target[w];
      end
    end
  end

  assign sel_dir     = gs_ctr[first_off^ghist_cur[1:0]][1];
  assign pred_taken  = pred_valid && ((sel_type != CF_BRANCH) || sel_dir);
  assign split       = pred_valid && !pred_taken && later_hit;
  assign pred_target = (sel_type == CF_RET) ? ras_top : sel_target;
  assign seq_block   = lk_block + FeBlockW'(1);
  assign after_first = (first_off == 2'd3) ? {seq_block, 2'd0} : {lk_block, first_off + 2'd1};

  always_comb begin
    if (pred_taken) begin
      lk_next_pc_o = pred_target;
    end else if (split) begin
      lk_next_pc_o = after_first;
    end else begin
      lk_next_pc_o = {seq_block, 2'd0};
    end
  end

  always_comb begin
    lk_seg_o             = '0;
    lk_seg_o.block       = lk_block;
    lk_seg_o.start       = lk_start;
    lk_seg_o.last        = (pred_taken || split) ? first_off : 2'd3;
    lk_seg_o.pred_valid  = pred_valid;
    lk_seg_o.pred_off    = first_off;
    lk_seg_o.pred_taken  = pred_taken;
    lk_seg_o.pred_target = pred_target;
    lk_seg_o.pred_way    = FeWayW'(way_idx);
    lk_seg_o.ghist       = IbGhistW'(ghist_cur);
    lk_seg_o.ras_ptr     = ras_ptr;
  end

  // Speculative updates of a granted block.
  assign ras_sp_push = lk_fire_i && pred_taken && (sel_type == CF_CALL);
  assign ras_sp_pop  = lk_fire_i && pred_taken && (sel_type == CF_RET);
  assign ras_sp_addr = after_first;

  always_comb begin
    ghist_d = ghist_cur;
    if (lk_fire_i && pred_valid && (sel_type == CF_BRANCH)) begin
      ghist_d = {ghist_cur[GhW-2:0], pred_taken};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghist_q <= '0;
    end else begin
      ghist_q <= ghist_d;
    end
  end

  // Unused: fields of the resolution that prediction does not need, history bits above GhW.
  logic unused_update;
  assign unused_update = ^{bp_update_i.pc[0], bp_update_i.target[0], bp_update_i.bp.pred_taken,
                           bp_update_i.bp.pred_target, bp_update_i.bp.btb_hit,
                           bp_update_i.bp.ghist, de_restore_ghist_i, rp_ghist_i, cm_ghist_i};

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_way_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(way_sel));
  a_way_sel_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pred_valid |-> $onehot(way_sel));
  a_split_not_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split |-> (first_off != 2'd3));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_bpu
