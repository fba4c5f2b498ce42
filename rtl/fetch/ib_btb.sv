// ib_btb: set-associative branch target buffer, Cfg.BtbEntries entries in Cfg.BtbWays ways.
// An entry belongs to the fetch block that holds the control transfer's last halfword: set index
// block[log2(sets)-1:0], tag the block bits above, plus that halfword's offset, the type and the
// target (pc[31:1]). Flop array.
// Lookup: combinational, the ways of one set with their hit flags (valid and tag equal); a
// second lookup port of the same kind serves the block after a restart target.
// Training: one write per cycle; a hit on tag and offset is rewritten in place, otherwise the
// entry is installed in the lowest invalid way or the set's round-robin way. A not-taken branch
// that hits an entry of another type invalidates it. Invalidate port: clears one entry's valid
// bit (training wins on the same entry). Writes are seen by lookups from the next cycle.
module ib_btb
  import ib_pkg::*;
  import ib_fetch_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned Ways = Cfg.BtbWays
) (
    // Clock and reset
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Lookup (F1)
    input  logic        [FeBlockW-1:0]              lk_block_i,   // fetch block, pc[31:3]
    output logic        [    Ways-1:0]              lk_hit_o,     // per way: entry of the block
    output logic        [    Ways-1:0][        1:0] lk_off_o,     // per way: offset
    output ib_cf_type_e [    Ways-1:0]              lk_type_o,    // per way: type
    output logic        [    Ways-1:0][FeHwPcW-1:0] lk_target_o,  // per way: target
    // Training (resolution from EX, registered)
    input  logic                                    tr_valid_i,
    input  logic        [ FeHwPcW-1:0]              tr_pc_i,      // last halfword, pc[31:1]
    input  logic                                    tr_taken_i,
    input  ib_cf_type_e                             tr_type_i,
    input  logic        [ FeHwPcW-1:0]              tr_target_i,
    // Invalidate (repair of an inconsistent prediction)
    input  logic                                    inv_valid_i,
    input  logic        [ FeHwPcW-1:0]              inv_pc_i,     // halfword that carried the hit
    input  logic        [  FeWayW-1:0]              inv_way_i,
    // Second lookup (the block after the first one, for a double lookup)
    input  logic        [FeBlockW-1:0]              lk2_block_i,
    output logic        [    Ways-1:0]              lk2_hit_o,
    output logic        [    Ways-1:0][        1:0] lk2_off_o,
    output ib_cf_type_e [    Ways-1:0]              lk2_type_o,
    output logic        [    Ways-1:0][FeHwPcW-1:0] lk2_target_o
);

  localparam int unsigned Sets = Cfg.BtbEntries / Cfg.BtbWays;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned TagW = FeBlockW - SetW;

  if (Ways < 1 || Ways > (1 << FeWayW) || (Ways & (Ways - 1)) != 0) begin : g_ways_err
    $error("ib_btb: Cfg.BtbWays must be a power of two from 1 to 8");
  end
  if (Cfg.BtbEntries % Cfg.BtbWays != 0 || Sets < 2 || (Sets & (Sets - 1)) != 0) begin : g_sets_err
    $error("ib_btb: Cfg.BtbEntries / Cfg.BtbWays must be a power of two of at least 2");
  end

  typedef struct packed {
    logic [TagW-1:0]    tag;
    logic [1:0]         off;
    ib_cf_type_e        cf_type;
    logic [FeHwPcW-1:0] target;
  } btb_entry_t;

  btb_entry_t  [Ways-1:0]                            entry_q   [Sets];
  logic        [Ways-1:0]                            valid_q   [Sets];
  logic        [WayW-1:0]                            victim_q  [Sets];

  // -----------------------------------------------------------------------------------------
  // Lookup
  // -----------------------------------------------------------------------------------------
  // Port 0 is the lookup of the fetch block, port 1 that of the block after it.
  logic        [     1:0][FeBlockW-1:0]              pt_block;
  logic        [     1:0][    Ways-1:0]              pt_hit;
  logic        [     1:0][    Ways-1:0][        1:0] pt_off;
  ib_cf_type_e [     1:0][    Ways-1:0]              pt_type;
  logic        [     1:0][    Ways-1:0][FeHwPcW-1:0] pt_target;

  assign pt_block = {lk2_block_i, lk_block_i};

  for (genvar p = 0; p < 2; p++) begin : g_lk
    logic [SetW-1:0] set;
    logic [TagW-1:0] tag;

    assign set = pt_block[p][SetW-1:0];
    assign tag = pt_block[p][FeBlockW-1:SetW];

    always_comb begin
      for (int unsigned w = 0; w < Ways; w++) begin
        pt_hit[p][w]    = valid_q[set][w] && (entry_q[set][w].tag == tag);
        pt_off[p][w]    = entry_q[set][w].off;
        pt_type[p][w]   = entry_q[set][w].cf_type;
        pt_target[p][w] = entry_q[set][w].target;
      end
    end
  end

  assign lk_hit_o     = pt_hit[0];
  assign lk_off_o     = pt_off[0];
  assign lk_type_o    = pt_type[0];
  assign lk_target_o  = pt_target[0];
  assign lk2_hit_o    = pt_hit[1];
  assign lk2_off_o    = pt_off[1];
  assign lk2_type_o   = pt_type[1];
  assign lk2_target_o = pt_target[1];

  // -----------------------------------------------------------------------------------------
  // Training: find the entry (tag and offset), choose the way
  // -----------------------------------------------------------------------------------------
  logic [SetW-1:0] tr_set;
  logic [TagW-1:0] tr_tag;
  logic [     1:0] tr_off;
  logic [Ways-1:0] tr_match;  // way holds this control transfer
  logic            tr_hit;
  logic [WayW-1:0] tr_hit_way;
  logic            tr_free;  // the set has an invalid way
  logic [WayW-1:0] tr_free_way;  // lowest invalid way
  logic [WayW-1:0] tr_wr_way;
  logic            tr_install;  // write the entry
  logic            tr_kill;  // invalidate the matching entry (not-taken, other type)
  logic            tr_advance;  // advance the set's round-robin pointer

  assign tr_set = tr_pc_i[2+:SetW];
  assign tr_tag = tr_pc_i[FeHwPcW-1:2+SetW];
  assign tr_off = tr_pc_i[1:0];

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      tr_match[w] = valid_q[tr_set][w] && (entry_q[tr_set][w].tag == tr_tag) &&
                    (entry_q[tr_set][w].off == tr_off);
    end
  end

  always_comb begin
    tr_hit     = 1'b0;
    tr_hit_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (tr_match[w]) begin
        tr_hit     = 1'b1;
        tr_hit_way = WayW'(w);
      end
    end
  end

  always_comb begin
    tr_free     = 1'b0;
    tr_free_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!valid_q[tr_set][w]) begin
        tr_free     = 1'b1;
        tr_free_way = WayW'(w);
      end
    end
  end

  always_comb begin
    if (tr_hit) begin
      tr_wr_way = tr_hit_way;
    end else if (tr_free) begin
      tr_wr_way = tr_free_way;
    end else begin
      tr_wr_way = victim_q[tr_set];
    end
  end

  assign tr_install = tr_valid_i && tr_taken_i;
  assign tr_advance = tr_install && !tr_hit && !tr_free;
  assign tr_kill    = tr_valid_i && !tr_taken_i && tr_hit &&
                      (entry_q[tr_set][tr_hit_way].cf_type != CF_BRANCH);

  // -----------------------------------------------------------------------------------------
  // Invalidate
  // -----------------------------------------------------------------------------------------
  logic [SetW-1:0] inv_set;
  logic [WayW-1:0] inv_way;

  assign inv_set = inv_pc_i[2+:SetW];
  assign inv_way = inv_way_i[WayW-1:0];

  // -----------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------
  // Entry contents: datapath, written on install only.
  always_ff @(posedge clk_i) begin
    if (tr_install) begin
      entry_q[tr_set][tr_wr_way] <= '{
          tag: tr_tag,
          off: tr_off,
          cf_type: tr_type_i,
          target: tr_target_i
      };
    end
  end

  // Valid bits: invalidate first, then training (install sets, kill clears) wins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        valid_q[s] <= '0;
      end
    end else begin
      if (inv_valid_i) begin
        valid_q[inv_set][inv_way] <= 1'b0;
      end
      if (tr_install) begin
        valid_q[tr_set][tr_wr_way] <= 1'b1;
      end else if (tr_kill) begin
        valid_q[tr_set][tr_hit_way] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        victim_q[s] <= '0;
      end
    end else if (tr_advance) begin
      victim_q[tr_set] <= victim_q[tr_set] + WayW'(1);
    end
  end

  // Unused: way index bits above the configured ways; halfword address bits other than the set.
  logic unused_inv;
  assign unused_inv = ^{inv_way_i, inv_pc_i};

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // At most one way holds a given control transfer (no duplicate entries).
  a_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tr_valid_i |-> $onehot0(tr_match));
  // The invalidated way exists.
  a_inv_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_valid_i |-> (32'(inv_way_i) < Ways));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_btb
