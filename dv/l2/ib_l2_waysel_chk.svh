// ib_l2_waysel_chk: unit check of ib_l2_waysel (mode waysel) against the l2 chapter's rule
// (Transactions, allocation of a miss): the ways holding the line are the valid ones without a
// double error whose tag equals the line's; the victim is an invalid way (or one with a double
// error), else a valid way without presence, else a valid way, never a way with a fill pending
// or held by a transaction-table entry (its line's way, or a victim way under eviction). Each
// cycle a random row (every state bit random, a fill pending on valid and invalid ways alike),
// random entries, random pass valid and advance; for a valid pass the outputs are compared with
// this rule: a candidate exists exactly when a way qualifies, and the one named is of the best
// class that has one. The round-robin order within a class is not checked.
class ib_l2_waysel_chk;
  virtual ib_l2_waysel_if vif;
  ib_l2_ref ref_m;
  int unsigned cycles = 20000;
  int unsigned n_checked;
  int unsigned n_vc;  // passes with a candidate
  int unsigned n_pend;  // passes with a valid way whose fill is pending

  localparam int unsigned IdxW = l2_index_w(Cfg);
  localparam int unsigned TagW = l2_tag_w(Cfg);

  function logic [IdxW-1:0] set_of(logic [31:5] l);
    return l[6+:IdxW];
  endfunction

  function logic [TagW-1:0] tag_of(logic [31:5] l);
    return l[31-:TagW];
  endfunction

  // A line of the same set as l (half of the time) or any line.
  function logic [31:5] near(logic [31:5] l);
    logic [31:5] r = 27'($urandom);
    if ($urandom_range(0, 1) == 0) r[6+:IdxW] = set_of(l);
    return r;
  endfunction

  function void drive();
    logic [31:5] l = 27'($urandom);
    int          hw = ($urandom_range(0, 2) == 0) ? int'($urandom_range(0, Ways - 1)) : -1;
    vif.valid   = $urandom_range(0, 9) != 0;
    vif.advance = $urandom_range(0, 1);
    vif.line    = l;
    for (int unsigned w = 0; w < Ways; w++) begin
      logic [TagW-1:0] tg = TagW'($urandom);
      if (int'(w) == hw) tg = tag_of(l);
      else if (tg == tag_of(l)) tg = ~tg;
      vif.tag[w]      = tg;
      vif.st[w].valid = $urandom_range(0, 9) < 7;
      vif.st[w].pend  = $urandom_range(0, 3) == 0;
      vif.st[w].dirty = $urandom_range(0, 1);
      vif.st[w].uniq  = $urandom_range(0, 1);
      vif.st[w].pres  = ($urandom_range(0, 1) == 0) ? '0 : L2Cores'($urandom);
      vif.dbl[w]      = $urandom_range(0, 9) == 0;
    end
    for (int unsigned j = 0; j < L2TtabEntries; j++) begin
      l2_tt_t e = '0;
      e.st         = ($urandom_range(0, 2) == 0) ? TT_FREE : l2_tt_state_e'($urandom_range(1, 7));
      e.addr       = {near(l), 5'($urandom)};
      e.way_valid  = $urandom_range(0, 3) == 0;
      e.way        = 3'($urandom_range(0, Ways - 1));
      e.vict_valid = $urandom_range(0, 3) == 0;
      e.vict_line  = near(l);
      e.vict_way   = 3'($urandom_range(0, Ways - 1));
      vif.ent[j]   = e;
    end
  endfunction

  function void check();
    logic [Ways-1:0] busy = '0;
    logic [Ways-1:0] hit;
    logic [Ways-1:0] c_inv;
    logic [Ways-1:0] c_clean;
    logic [Ways-1:0] c_any;
    logic [Ways-1:0] best;
    if (!vif.valid) return;
    n_checked++;
    for (int unsigned j = 0; j < L2TtabEntries; j++) begin
      l2_tt_t e = vif.ent[j];
      if (e.st != TT_FREE && e.way_valid && set_of(e.addr[31:5]) == set_of(vif.line))
        busy[e.way] = 1;
      if (e.st != TT_FREE && e.vict_valid && set_of(e.vict_line) == set_of(vif.line))
        busy[e.vict_way] = 1;
    end
    for (int unsigned w = 0; w < Ways; w++) begin
      l2_state_t s = vif.st[w];
      bit        ok = !busy[w] && !s.pend;
      hit[w]     = s.valid && !vif.dbl[w] && vif.tag[w] == tag_of(vif.line);
      c_inv[w]   = ok && (!s.valid || vif.dbl[w]);
      c_clean[w] = ok && s.valid && !vif.dbl[w] && s.pres == '0;
      c_any[w]   = ok && s.valid && !vif.dbl[w];
      if (s.valid && s.pend) n_pend++;
    end
    best = (c_inv != '0) ? c_inv : (c_clean != '0) ? c_clean : c_any;
    if (vif.hitv !== hit)
      ref_m.err($sformatf("waysel: ways holding the line %b, expected %b", vif.hitv, hit));
    if (vif.vc_valid !== (best != '0))
      ref_m.err($sformatf(
                "waysel: candidate %0d, expected %0d (invalid %b, clean %b, valid %b)",
                vif.vc_valid,
                best != '0,
                c_inv,
                c_clean,
                c_any
                ));
    else if (vif.vc_valid && (vif.vc_way >= Ways || !best[vif.vc_way]))
      ref_m.err($sformatf(
                "waysel: victim way %0d not of the best class (invalid %b, clean %b, valid %b)",
                vif.vc_way,
                c_inv,
                c_clean,
                c_any
                ));
    if (vif.vc_valid) n_vc++;
  endfunction

  task run();
    vif.rst_n = 0;
    drive();
    repeat (2) @(posedge vif.clk);
    #1 vif.rst_n = 1;
    repeat (cycles) begin
      @(posedge vif.clk);
      #1 drive();
      @(negedge vif.clk);
      ref_m.cycle++;
      check();
    end
    $display("l2: waysel check: %0d passes compared, %0d with a candidate, %0d valid pending ways",
             n_checked, n_vc, n_pend);
    if (n_checked < cycles / 2) ref_m.err("waysel check: too few passes compared");
  endtask
endclass
