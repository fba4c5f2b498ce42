// ib_bpu_seg: prediction of one fetch segment from the BTB ways of its block, the gshare row and
// the return-stack top. The first BTB hit at or after the start halfword is the predicted control
// transfer (taken: jump, call, return, or a branch whose counter says taken). Taken ends the
// segment there; a not-taken branch ends it only when another hit follows in the block (the next
// lookup starts after it). Outputs: segment descriptor (with the history and pointer checkpoint
// at its start), the next PC and the speculative update the segment makes when it is taken.
// Combinational, no latency, no handshake; ib_bpu instances it for the looked-up block and for
// the block after it (double lookup of a fetch restart).
module ib_bpu_seg
  import ib_pkg::*;
  import ib_fetch_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned Ways = Cfg.BtbWays,
    localparam int unsigned GhW  = $clog2(Cfg.GshareEntries)
) (
    // Looked-up block
    input  logic        [ FeBlockW-1:0]              block_i,       // pc[31:3]
    input  logic        [          1:0]              start_i,       // first halfword used
    input  logic                                     suppress_i,    // count no hit
    // Table outputs for the block
    input  logic        [     Ways-1:0]              btb_hit_i,     // per way: entry of the block
    input  logic        [     Ways-1:0][        1:0] btb_off_i,
    input  ib_cf_type_e [     Ways-1:0]              btb_type_i,
    input  logic        [     Ways-1:0][FeHwPcW-1:0] btb_target_i,
    input  logic        [          3:0][        1:0] gs_ctr_i,      // gshare row, by column
    input  logic        [      GhW-1:0]              ghist_i,       // history at the segment start
    input  logic        [IbRasPtrW-1:0]              ras_ptr_i,     // return-stack pointer there
    input  logic        [  FeHwPcW-1:0]              ras_top_i,     // return-stack top
    // Prediction
    output logic                                     hit_o,         // a counted BTB hit
    output ib_fe_seg_t                               seg_o,         // segment descriptor
    output logic        [  FeHwPcW-1:0]              next_pc_o,     // next pc[31:1]
    output logic                                     push_o,        // taken call: push
    output logic                                     pop_o,         // taken return: pop
    output logic        [  FeHwPcW-1:0]              push_addr_o,   // address after the call
    output logic                                     shift_o,       // conditional branch
    output logic                                     dir_o          // its predicted direction
);

  localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1;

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
        if (btb_hit_i[w] && (btb_off_i[w] == 2'(o))) begin
          hit_at[o] = 1'b1;
        end
      end
      if (2'(o) < start_i || suppress_i) begin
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
      if (btb_hit_i[w] && btb_off_i[w] == first_off) begin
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
        sel_type   = btb_type_i[w];
        sel_target = btb_target_i[w];
      end
    end
  end

  assign sel_dir     = gs_ctr_i[first_off^ghist_i[1:0]][1];
  assign pred_taken  = pred_valid && ((sel_type != CF_BRANCH) || sel_dir);
  assign split       = pred_valid && !pred_taken && later_hit;
  assign pred_target = (sel_type == CF_RET) ? ras_top_i : sel_target;
  assign seq_block   = block_i + FeBlockW'(1);
  assign after_first = (first_off == 2'd3) ? {seq_block, 2'd0} : {block_i, first_off + 2'd1};

  always_comb begin
    if (pred_taken) begin
      next_pc_o = pred_target;
    end else if (split) begin
      next_pc_o = after_first;
    end else begin
      next_pc_o = {seq_block, 2'd0};
    end
  end

  always_comb begin
    seg_o             = '0;
    seg_o.block       = block_i;
    seg_o.start       = start_i;
    seg_o.last        = (pred_taken || split) ? first_off : 2'd3;
    seg_o.pred_valid  = pred_valid;
    seg_o.pred_off    = first_off;
    seg_o.pred_taken  = pred_taken;
    seg_o.pred_target = pred_target;
    seg_o.pred_way    = FeWayW'(way_idx);
    seg_o.ghist       = IbGhistW'(ghist_i);
    seg_o.ras_ptr     = ras_ptr_i;
    seg_o.ras_top     = ras_top_i;
  end

  assign hit_o       = pred_valid;
  assign push_o      = pred_taken && (sel_type == CF_CALL);
  assign pop_o       = pred_taken && (sel_type == CF_RET);
  assign push_addr_o = after_first;
  assign shift_o     = pred_valid && (sel_type == CF_BRANCH);
  assign dir_o       = pred_taken;

`ifndef SYNTHESIS
  // Combinational unit: immediate assertions on known values.
  always_comb begin
    if (!$isunknown({way_sel, split, first_off})) begin
      a_way_sel_onehot : assert ($onehot0(way_sel));
      a_way_sel_hit : assert (!pred_valid || $onehot(way_sel));
      a_split_not_last : assert (!split || (first_off != 2'd3));
    end
  end
`endif

endmodule : ib_bpu_seg
