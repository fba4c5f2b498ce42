// ib_l2_waysel: tag compare and victim choice of an L2 bank (P2; doc/l2.rst, transactions).
// Function: from the checked row of the pass's set: the ways holding the pass's line (valid,
//   no double error, tag equal); the victim candidate: an invalid way (or one with a double
//   error), else a valid way without presence, else a valid way, the invalid class searched
//   from way 0 and the others from a round-robin start that advances with every missing
//   lookup (taken or retried, so a retry tries another way); in no class a way with a fill
//   pending or held by a transaction-table entry (its line's way, or a victim way under
//   eviction).
// Combinational outputs, used only when valid_i names a pass in P2 (the row and the line are
//   datapath registers without reset); the round-robin start is the only state.
module ib_l2_waysel
  import ib_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned Ways = Cfg.L2Ways,
    localparam int unsigned IdxW = l2_index_w(Cfg),
    localparam int unsigned TagW = l2_tag_w(Cfg),
    localparam int unsigned WayW = $clog2(Cfg.L2Ways),
    localparam int unsigned N    = L2TtabEntries
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // The pass and its row
    input  logic                           valid_i,     // a pass is in P2 (assertions)
    input  logic      [    31:5]           line_i,      // the pass's line
    input  logic      [Ways-1:0][TagW-1:0] tag_i,       // corrected tags
    input  l2_state_t [Ways-1:0]           st_i,        // corrected states
    input  logic      [Ways-1:0]           dbl_i,       // ways with a double error
    input  l2_tt_t    [   N-1:0]           ent_i,       // transaction-table entries
    input  logic                           advance_i,   // a lookup missed
    // Result
    output logic      [Ways-1:0]           hitv_o,      // ways holding the line
    output logic                           vc_valid_o,  // a victim candidate exists
    output logic      [     2:0]           vc_way_o     // its way
);

  function automatic logic [IdxW-1:0] set_of(logic [31:5] line);
    return line[6+:IdxW];
  endfunction
  function automatic logic [TagW-1:0] tag_of(logic [31:5] line);
    return line[31-:TagW];
  endfunction

  logic [Ways-1:0] busy;
  logic [Ways-1:0] c_inv;
  logic [Ways-1:0] c_clean;
  logic [Ways-1:0] c_any;
  logic [     2:0] rr_q;  // round-robin start among the candidates


  // Ways of the set held by entries: their line's way, and a way being evicted by another
  // entry (its back-invalidation under way).
  logic [IdxW-1:0] p2_set;
  assign p2_set = set_of(line_i);

  always_comb begin
    busy = '0;
    for (int unsigned j = 0; j < N; j++) begin
      logic [IdxW-1:0] eset;
      logic [IdxW-1:0] vset;
      eset = set_of(ent_i[j].addr[31:5]);
      vset = set_of(ent_i[j].vict_line);
      if ((ent_i[j].st != TT_FREE) && ent_i[j].way_valid && (eset == p2_set)) begin
        busy[ent_i[j].way[WayW-1:0]] = 1'b1;
      end
      if ((ent_i[j].st != TT_FREE) && ent_i[j].vict_valid && (vset == p2_set)) begin
        busy[ent_i[j].vict_way[WayW-1:0]] = 1'b1;
      end
    end
    for (int unsigned w = 0; w < Ways; w++) begin
      hitv_o[w]  = st_i[w].valid && !dbl_i[w] && (tag_i[w] == tag_of(line_i));
      c_any[w]   = st_i[w].valid && !dbl_i[w] && !st_i[w].pend && !busy[w];
      c_clean[w] = c_any[w] && (st_i[w].pres == '0);
      c_inv[w]   = (!st_i[w].valid || dbl_i[w]) && !st_i[w].pend && !busy[w];
    end
  end

  // First candidate at or after the round-robin start, in the best class.
  function automatic logic [3:0] pick_from(logic [Ways-1:0] cand, logic [2:0] start);
    logic [3:0] r;
    r = '0;
    for (int unsigned i = 0; i < Ways; i++) begin
      logic [2:0] w;
      w = 3'((32'(start) + i) % Ways);
      if (!r[3] && cand[w[WayW-1:0]]) r = {1'b1, w};
    end
    return r;
  endfunction

  always_comb begin
    logic [3:0] r;
    if (c_inv != '0) r = pick_from(c_inv, 3'd0);
    else if (c_clean != '0) r = pick_from(c_clean, rr_q);
    else r = pick_from(c_any, rr_q);
    vc_valid_o = r[3];
    vc_way_o   = r[2:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rr_q <= '0;
    else if (advance_i) rr_q <= (rr_q == 3'(Ways - 1)) ? 3'd0 : rr_q + 3'd1;
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> $onehot0(hitv_o))
  else $error("ib_l2_waysel: a line held in two ways of its set");
  a_victim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && vc_valid_o |->
                   !busy[vc_way_o[WayW-1:0]] && !st_i[vc_way_o[WayW-1:0]].pend)
  else $error("ib_l2_waysel: victim candidate held by an entry or pending");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_waysel
