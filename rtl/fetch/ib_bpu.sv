// ib_bpu: branch prediction of one fetch segment per cycle (F1) from the BTB, the gshare table
// and the return stack; speculative global history and return-stack pointer with their restore;
// training from EX resolutions.
// Lookup (combinational in F1, ib_bpu_seg): the first BTB hit at or after the start halfword is
// the predicted control transfer. Outputs: segment descriptor (with the history and pointer
// checkpoint at its start) and the next PC. State is updated only on lk_fire_i (request granted).
// Double lookup (lk_dbl_i): the next block is predicted too, from a second BTB and gshare read;
// when the first block has no counted hit, its segment runs to the block end without changing
// history or stack, so the second segment's prediction starts from the same state.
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
    input  logic          [  FeHwPcW-1:0] de_restore_ras_top_i,
    input  logic                          de_restore_push_i,
    input  logic          [  FeHwPcW-1:0] de_restore_push_addr_i,
    // Restore of a fetch restart (repair or replay)
    input  logic                          rp_valid_i,
    input  logic          [ IbGhistW-1:0] rp_ghist_i,
    input  logic          [IbRasPtrW-1:0] rp_ras_ptr_i,
    input  logic          [  FeHwPcW-1:0] rp_ras_top_i,
    // Commit redirect (trap, interrupt, return, refetch) with the checkpoint of the instruction
    // at which execution restarts, when WB held one
    input  logic                          cm_redirect_i,
    input  logic                          cm_ckpt_valid_i,
    input  logic          [ IbGhistW-1:0] cm_ghist_i,
    input  logic          [IbRasPtrW-1:0] cm_ras_ptr_i,
    input  logic          [  FeHwPcW-1:0] cm_ras_top_i,
    // Invalidation of the BTB entry that made an inconsistent prediction
    input  logic                          inv_valid_i,
    input  logic          [  FeHwPcW-1:0] inv_pc_i,                // halfword that carried it
    input  logic          [   FeWayW-1:0] inv_way_i,
    // Double lookup (fetch restart): the block after the looked-up one is predicted in the same
    // cycle; used when the first block has no counted hit (lk_dbl_o) and the fetch port grants
    // both blocks (lk_dbl_gnt_i, with lk_fire_i): the next PC and the speculative update are
    // then those of the second segment
    input  logic                          lk_dbl_i,                // double lookup wanted
    input  logic                          lk_dbl_gnt_i,            // both blocks granted
    output logic                          lk_dbl_o,                // second segment usable
    output ib_fe_seg_t                    lk_seg2_o                // its descriptor
);

  localparam int unsigned Ways = Cfg.BtbWays;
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
  logic [  FeHwPcW-1:0] ras_rs_top;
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
    ras_rs_top   = rp_ras_top_i;
    ras_rs_push  = 1'b0;
    ras_rs_pop   = 1'b0;
    ras_rs_addr  = de_restore_push_addr_i;
    if (cm_restore) begin
      ras_rs_valid = 1'b1;
      ras_rs_ptr   = cm_ras_ptr_i;
      ras_rs_top   = cm_ras_top_i;
    end else if (ex_restore) begin
      ras_rs_valid = 1'b1;
      ras_rs_ptr   = bp_update_i.bp.ras_ptr;
      ras_rs_top   = bp_update_i.bp.ras_top;
      ras_rs_push  = (bp_update_i.cf_type == CF_CALL);
      ras_rs_pop   = (bp_update_i.cf_type == CF_RET);
      ras_rs_addr  = ex_ret_addr;
    end else if (de_restore_valid_i && !cm_redirect_i) begin
      ras_rs_valid = 1'b1;
      ras_rs_ptr   = de_restore_ras_ptr_i;
      ras_rs_top   = de_restore_ras_top_i;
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
      .rs_top_i      (ras_rs_top),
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
  // Tables: port 0 looks up the fetch block, port 1 the block after it
  // -----------------------------------------------------------------------------------------
  logic        [1:0][FeBlockW-1:0]              pt_block;
  logic        [1:0][    Ways-1:0]              btb_hit;
  logic        [1:0][    Ways-1:0][        1:0] btb_off;
  ib_cf_type_e [1:0][    Ways-1:0]              btb_type;
  logic        [1:0][    Ways-1:0][FeHwPcW-1:0] btb_target;
  logic        [1:0][    RowW-1:0]              gs_row;
  logic        [1:0][         3:0][        1:0] gs_ctr;
  logic        [1:0][         1:0]              pt_start;
  logic        [1:0]                            pt_suppress;
  logic        [1:0]                            lk_start;

  assign lk_start       = lk_pc_i[1:0];
  assign pt_block[0]    = lk_pc_i[FeHwPcW-1:2];
  assign pt_block[1]    = pt_block[0] + FeBlockW'(1);
  assign pt_start[0]    = lk_start;
  assign pt_start[1]    = 2'd0;
  // The second block is predicted from its start; a repair suppresses the restarted block only.
  assign pt_suppress[0] = lk_suppress_i;
  assign pt_suppress[1] = 1'b0;
  assign gs_row[0]      = pt_block[0][RowW-1:0] ^ ghist_cur[GhW-1:2];
  assign gs_row[1]      = pt_block[1][RowW-1:0] ^ ghist_cur[GhW-1:2];

  ib_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lk_block_i  (pt_block[0]),
      .lk_hit_o    (btb_hit[0]),
      .lk_off_o    (btb_off[0]),
      .lk_type_o   (btb_type[0]),
      .lk_target_o (btb_target[0]),
      .tr_valid_i  (tr_valid_q),
      .tr_pc_i     (tr_pc_q),
      .tr_taken_i  (tr_taken_q),
      .tr_type_i   (tr_type_q),
      .tr_target_i (tr_target_q),
      .inv_valid_i (inv_valid_i),
      .inv_pc_i    (inv_pc_i),
      .inv_way_i   (inv_way_i),
      .lk2_block_i (pt_block[1]),
      .lk2_hit_o   (btb_hit[1]),
      .lk2_off_o   (btb_off[1]),
      .lk2_type_o  (btb_type[1]),
      .lk2_target_o(btb_target[1])
  );

  ib_gshare #(
      .Cfg(Cfg)
  ) u_gshare (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lk_row_i  (gs_row[0]),
      .lk_ctr_o  (gs_ctr[0]),
      .tr_valid_i(tr_valid_q && (tr_type_q == CF_BRANCH)),
      .tr_idx_i  (tr_idx),
      .tr_taken_i(tr_taken_q),
      .lk2_row_i (gs_row[1]),
      .lk2_ctr_o (gs_ctr[1])
  );

  // -----------------------------------------------------------------------------------------
  // Segment prediction: the looked-up block (0) and the next one (1)
  // -----------------------------------------------------------------------------------------
  logic       [1:0]              sg_hit;
  ib_fe_seg_t [1:0]              sg_seg;
  logic       [1:0][FeHwPcW-1:0] sg_next_pc;
  logic       [1:0]              sg_push;
  logic       [1:0]              sg_pop;
  logic       [1:0][FeHwPcW-1:0] sg_push_addr;
  logic       [1:0]              sg_shift;
  logic       [1:0]              sg_dir;
  logic                          use2;  // the granted lookup continues with the second segment
  logic                          sel;  // index of the segment whose prediction is used

  for (genvar p = 0; p < 2; p++) begin : g_seg
    ib_bpu_seg #(
        .Cfg(Cfg)
    ) u_seg (
        .block_i     (pt_block[p]),
        .start_i     (pt_start[p]),
        .suppress_i  (pt_suppress[p]),
        .btb_hit_i   (btb_hit[p]),
        .btb_off_i   (btb_off[p]),
        .btb_type_i  (btb_type[p]),
        .btb_target_i(btb_target[p]),
        .gs_ctr_i    (gs_ctr[p]),
        .ghist_i     (ghist_cur),
        .ras_ptr_i   (ras_ptr),
        .ras_top_i   (ras_top),
        .hit_o       (sg_hit[p]),
        .seg_o       (sg_seg[p]),
        .next_pc_o   (sg_next_pc[p]),
        .push_o      (sg_push[p]),
        .pop_o       (sg_pop[p]),
        .push_addr_o (sg_push_addr[p]),
        .shift_o     (sg_shift[p]),
        .dir_o       (sg_dir[p])
    );
  end

  assign lk_seg_o     = sg_seg[0];
  assign lk_dbl_o     = lk_dbl_i && !sg_hit[0];
  assign lk_seg2_o    = sg_seg[1];
  assign use2         = lk_dbl_o && lk_dbl_gnt_i;
  assign sel          = use2;
  assign lk_next_pc_o = sg_next_pc[sel];

  // Speculative updates of a granted lookup (the first segment has none when the second is
  // used).
  assign ras_sp_push  = lk_fire_i && sg_push[sel];
  assign ras_sp_pop   = lk_fire_i && sg_pop[sel];
  assign ras_sp_addr  = sg_push_addr[sel];

  always_comb begin
    ghist_d = ghist_cur;
    if (lk_fire_i && sg_shift[sel]) begin
      ghist_d = {ghist_cur[GhW-2:0], sg_dir[sel]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghist_q <= '0;
    end else begin
      ghist_q <= ghist_d;
    end
  end

  // Unused: the second segment's hit flag (it is used whole or not at all).
  logic unused_hit2;
  assign unused_hit2 = sg_hit[1];

  // Unused: fields of the resolution that prediction does not need, history bits above GhW.
  logic unused_update;
  assign unused_update = ^{bp_update_i.pc[0], bp_update_i.target[0], bp_update_i.bp.pred_taken,
                           bp_update_i.bp.pred_target, bp_update_i.bp.btb_hit,
                           bp_update_i.bp.ghist, de_restore_ghist_i, rp_ghist_i, cm_ghist_i};

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_dbl_no_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   use2 |-> !sg_push[0] && !sg_pop[0] && !sg_shift[0]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_bpu
