// ib_dcache_lk_victim: the lookup's view of the line and its set beyond the arrays (stage L1,
//   combinational): the MSHR holding the line, the free MSHR, the buffer line holding the line,
//   the ways other MSHRs reserve, the victim way and whether an MSHR may be allocated.
// Function: victim is an invalid way neither reserved nor pinned, else the first of the
//   pseudo-LRU way and its neighbours (way ^ 1, ^ 2, ^ 3) that is neither; an allocation needs
//   a free MSHR, no MSHR or buffer line holding the line, the uncached path idle and, for a
//   dirty victim, a loadable write-back line whose buffer lines
//   hold no line of the victim's set and way; a clean valid victim needs the evict line for its
//   Evict and waits while a buffer line holds that line (its Evict follows the write-back).
// Latency: combinational (part of ib_dcache_lookup's stage L1).
// Handshakes: none.
module ib_dcache_lk_victim
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault,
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
    // The looked-up line and the way of a walk step
    input  logic [DcLineW-1:0]              line_i,
    input  logic [ IndexW-1:0]              index_i,
    input  logic [        1:0]              walk_way_i,
    // Arrays: state of the set
    input  logic [   Ways-1:0]              valid_i,
    input  logic [   Ways-1:0]              dirty_i,
    input  logic [        1:0]              plru_victim_i,
    input  logic [   Ways-1:0]              pinned_i,        // a held AMO's way (not a victim)
    input  logic [   Ways-1:0][  TagEW-1:0] tag_i,           // tags of the set (victim's line)
    // MSHRs, buffer lines, uncached path
    input  logic [  Mshrs-1:0]              ms_active_i,
    input  logic [  Mshrs-1:0][DcLineW-1:0] ms_line_i,
    input  logic [  Mshrs-1:0][        1:0] ms_way_i,
    input  logic [     NB-1:0]              wb_busy_i,
    input  logic                            wb_full_i,       // no write-back line can be loaded
    input  logic [     NB-1:0][DcLineW-1:0] wb_line_i,
    input  logic [     NB-1:0][ IndexW-1:0] wb_index_i,      // set and way copied from
    input  logic [     NB-1:0][        1:0] wb_way_i,
    input  logic                            uc_idle_i,
    input  logic                            el_free_i,       // the evict line can be loaded
    // Results
    output logic                            in_ms_o,         // an MSHR holds the line
    output logic [    MsW-1:0]              in_ms_idx_o,
    output logic [    MsW-1:0]              free_idx_o,
    output logic                            in_wbb_o,        // a buffer line holds the line
    output logic [    NbW-1:0]              in_wbb_idx_o,
    output logic [        1:0]              victim_o,
    output logic                            victim_valid_o,
    output logic                            victim_dirty_o,
    output logic                            walk_held_o,     // the walk's way is held
    output logic                            can_alloc_o,
    output logic                            can_upg_o        // an upgrade may be allocated
);

  logic [Mshrs-1:0] line_ms;
  logic [ Ways-1:0] reserved;

  logic             any_free;
  logic             victim_held;

  always_comb begin
    in_ms_o     = 1'b0;
    in_ms_idx_o = '0;
    any_free    = 1'b0;
    free_idx_o  = '0;
    reserved    = '0;
    for (int i = Mshrs - 1; i >= 0; i--) begin
      line_ms[i] = ms_active_i[i] && (ms_line_i[i] == line_i);
      if (line_ms[i]) begin
        in_ms_o     = 1'b1;
        in_ms_idx_o = MsW'(i);
      end
      if (!ms_active_i[i]) begin
        any_free   = 1'b1;
        free_idx_o = MsW'(i);
      end
      if (ms_active_i[i] && (ms_line_i[i][IndexW-1:0] == index_i)) begin
        reserved[ms_way_i[i][WayW-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    in_wbb_o     = 1'b0;
    in_wbb_idx_o = '0;
    for (int i = NB - 1; i >= 0; i--) begin
      if (wb_busy_i[i] && (wb_line_i[i] == line_i)) begin
        in_wbb_o     = 1'b1;
        in_wbb_idx_o = NbW'(i);
      end
    end
  end

  // Victim: an invalid way neither reserved nor pinned, else the first of the pseudo-LRU way
  // and its neighbours that is neither (another MSHR reserves at most one way of the set and
  // at most one way is pinned, so one of them is free).
  logic [Ways-1:0] avoid;

  assign avoid = reserved | pinned_i;

  always_comb begin
    logic [1:0] cand;
    victim_o = plru_victim_i;
    for (int k = Ways - 1; k >= 0; k--) begin
      cand = plru_victim_i ^ 2'(k);
      if (!avoid[cand[WayW-1:0]]) victim_o = cand;
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!valid_i[w] && !avoid[w]) victim_o = 2'(w);
    end
  end

  assign victim_valid_o = valid_i[victim_o[WayW-1:0]];
  assign victim_dirty_o = valid_i[victim_o[WayW-1:0]] && dirty_i[victim_o[WayW-1:0]];
  // A dirty line may be written back while an older write-back of it (a cbo.clean or clean walk
  // copy, the line dirtied again since) still waits for its B on the other write-back line: the
  // two writes would have two IDs and no order. So a line is never loaded while a write-back
  // line holds it. The victim and the walk line are matched by the set and way a write-back
  // line was copied from (registered terms; a later line of that way matches too and merely
  // waits for that B), a CBO line by its address (in_wbb_o).
  always_comb begin
    victim_held = 1'b0;
    walk_held_o = reserved[walk_way_i[WayW-1:0]];
    for (int unsigned i = 0; i < NB; i++) begin
      if (wb_busy_i[i] && wb_index_i[i] == index_i) begin
        if (wb_way_i[i] == victim_o) victim_held = 1'b1;
        if (wb_way_i[i] == walk_way_i) walk_held_o = 1'b1;
      end
    end
  end

  // The clean victim's line in a buffer line (a write-back of it in flight).
  logic victim_line_held;

  always_comb begin
    victim_line_held = 1'b0;
    for (int unsigned i = 0; i < NB; i++) begin
      if (wb_busy_i[i] && (wb_line_i[i] == {tag_i[victim_o][TagW-1:0], index_i})) begin
        victim_line_held = 1'b1;
      end
    end
  end

  // No refill while the uncached path holds a transfer: its store (posted, taken before the
  // cache was enabled) may be to the line, and the refill must not read memory before its B.
  assign can_alloc_o    = any_free && !in_ms_o && !in_wbb_o && uc_idle_i
                      && !(victim_dirty_o && (wb_full_i || victim_held))
                      && !(victim_valid_o && !victim_dirty_o && (!el_free_i || victim_line_held));
  assign can_upg_o = any_free && !in_ms_o && !in_wbb_o && uc_idle_i;

endmodule : ib_dcache_lk_victim
