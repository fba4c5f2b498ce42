// ib_dc_cov: coverage of the D-cache states as the specification names them, observed at the
// unit's ports each cycle: per MSHR (refill ID) idle, waiting for the critical word, filling,
// hit-under-miss (a read answered the cycle after its grant while the refill runs); the
// write-back buffer's lines (one write ID each) empty, holding a dirty victim (its AW offered),
// draining on AW/W, waiting for B, and with two lines: both lines held, a line's AW taken while
// the other line waits for its B, the B of the later write-back before the earlier's; the fill
// buffer's beats arrived and reads served from it (answered later than a hit,
// while a refill of their line runs or has just ended). Answered reads and completed bus
// transactions arrive by mailbox from the read agent and the slave. report() prints the hits
// and fails on a state the run should reach and did not.
class ib_dc_cov;
  virtual ib_dc_lsu_if vif;
  virtual ib_axi_if avif;
  mailbox #(ib_dc_rd_txn) rd_mbx;
  mailbox #(ib_dc_axi_txn) axi_mbx;
  // Observed state
  bit rf_busy[2];  // refill ID i has an AR handshaken, RLAST not yet
  logic [31:0] rf_line[2];
  int unsigned rf_beats[2];
  longint unsigned rf_end[2];  // cycle of the last RLAST
  int unsigned wb_w[2];  // W beats of write-back line i handshaken
  bit wb_aw[2];  // write-back line i: AW handshaken, B not yet
  longint unsigned wb_aw_cycle[2];  // cycle of that AW
  // Sampled values
  int mshr;
  int mshr_st;  // 0 idle, 1 waiting for the critical word, 2 filling, 3 hit
  int wbb_st;  // 0 empty, 1 holding (AW offered), 2 draining, 3 waiting for B
  int fb_beats;
  int fb_served;  // 1 before the last beat, 2 after it (engine writing)
  int both_busy;
  int unsigned hit_mshr[2][4];
  int unsigned hit_wbb[4];
  int unsigned hit_fb[3];
  int unsigned hit_beats[9];
  int unsigned hit_mum;
  int wb2_ev;  // 0 both lines held, 1 AW under the other's B wait, 2 B out of order
  int unsigned hit_wb2[3];

  covergroup cg_mshr;
    cp_id: coverpoint mshr {bins id[] = {[0 : 1]};}
    cp_st: coverpoint mshr_st {
      bins idle = {0}; bins wait_crit = {1}; bins filling = {2}; bins hit_under_miss = {3};
    }
    x_id_st: cross cp_id, cp_st;
  endgroup

  covergroup cg_wbb;
    cp_st: coverpoint wbb_st {
      bins empty = {0}; bins holding = {1}; bins draining = {2}; bins wait_b = {3};
    }
    cp_miss: coverpoint both_busy {bins b[] = {[0 : 1]};}
  endgroup

  covergroup cg_wb2;
    cp_ev: coverpoint wb2_ev {bins both_held = {0}; bins aw_under_b = {1}; bins b_reorder = {2};}
  endgroup

  covergroup cg_fb;
    cp_beats: coverpoint fb_beats {bins b[] = {[1 : 7]};}
    cp_served: coverpoint fb_served {bins before_last = {1}; bins after_last = {2};}
  endgroup

  function new(virtual ib_dc_lsu_if vif, virtual ib_axi_if avif, mailbox#(ib_dc_rd_txn) rd_mbx,
               mailbox#(ib_dc_axi_txn) axi_mbx);
    this.vif     = vif;
    this.avif    = avif;
    this.rd_mbx  = rd_mbx;
    this.axi_mbx = axi_mbx;
    cg_mshr      = new();
    cg_wbb       = new();
    cg_fb        = new();
    cg_wb2       = new();
  endfunction

  function automatic void reset();
    foreach (rf_busy[i]) rf_busy[i] = 0;
    foreach (wb_aw[i]) begin
      wb_w[i]  = 0;
      wb_aw[i] = 0;
    end
  endfunction

  function automatic void sample ();
    ib_dc_rd_txn  t;
    ib_dc_axi_txn x;
    bit           hit_now;
    if (!vif.rst_n) begin
      reset();
      return;
    end
    // Answered reads: hits and fill-buffer answers
    hit_now = 0;
    while (rd_mbx.try_get(
        t
    )) begin
      if (vif.cycle == t.gnt_cycle + 1 && !t.killed && !t.deny) hit_now = 1;
      for (int i = 0; i < Mshrs; i++) begin
        if (line_of(t.addr) == rf_line[i] && vif.cycle > t.gnt_cycle + 1 && !t.killed) begin
          fb_served = 0;
          if (rf_busy[i] && rf_beats[i] != 0) fb_served = 1;
          else if (!rf_busy[i] && vif.cycle <= rf_end[i] + 6) fb_served = 2;
          if (fb_served != 0) begin
            hit_fb[fb_served]++;
            cg_fb.sample();
          end
        end
      end
    end
    while (axi_mbx.try_get(
        x
    )) begin
    end
    // MSHRs
    both_busy = Mshrs > 1 && rf_busy[0] && rf_busy[1];
    if (both_busy) hit_mum++;
    for (int i = 0; i < Mshrs; i++) begin
      mshr    = i;
      mshr_st = 0;
      if (rf_busy[i] || (avif.arvalid && avif.arid == i)) mshr_st = rf_beats[i] == 0 ? 1 : 2;
      hit_mshr[i][mshr_st]++;
      cg_mshr.sample();
      if (mshr_st != 0 && hit_now) begin
        mshr_st = 3;
        hit_mshr[i][3]++;
        cg_mshr.sample();
      end
    end
    // Write-back lines
    for (int i = 0; i < WbN; i++) begin
      wbb_st = 0;
      if (avif.awvalid && avif.awid == wb_id(i) && !wb_aw[i]) wbb_st = 1;
      else if (wb_aw[i] && wb_w[i] < Beats) wbb_st = 2;
      else if (wb_aw[i]) wbb_st = 3;
      hit_wbb[wbb_st]++;
      cg_wbb.sample();
    end
    if (WbN > 1) begin
      if ((wb_aw[0] || (avif.awvalid && avif.awid == wb_id(
              0
          ))) && (wb_aw[1] || (avif.awvalid && avif.awid == wb_id(
              1
          )))) begin
        wb2_ev = 0;
        hit_wb2[0]++;
        cg_wb2.sample();
      end
      for (int i = 0; i < 2; i++) begin
        if (avif.awvalid && avif.awready && avif.awid == wb_id(
                i
            ) && wb_aw[1-i] && wb_w[1-i] >= Beats) begin
          wb2_ev = 1;
          hit_wb2[1]++;
          cg_wb2.sample();
        end
        if (avif.bvalid && avif.bready && avif.bid == wb_id(
                i
            ) && wb_aw[i] && wb_aw[1-i] && wb_aw_cycle[1-i] < wb_aw_cycle[i]) begin
          wb2_ev = 2;
          hit_wb2[2]++;
          cg_wb2.sample();
        end
      end
    end
    // Handshakes of this cycle update the observed state
    if (avif.arvalid && avif.arready && int'(avif.arid) < Mshrs) begin
      rf_busy[avif.arid[0]]  = 1;
      rf_line[avif.arid[0]]  = line_of(avif.araddr);
      rf_beats[avif.arid[0]] = 0;
    end
    if (avif.rvalid && avif.rready && int'(avif.rid) < Mshrs) begin
      rf_beats[avif.rid[0]]++;
      if (!avif.rlast) begin
        fb_beats = rf_beats[avif.rid[0]];
        hit_beats[fb_beats]++;
        cg_fb.sample();
      end else begin
        rf_busy[avif.rid[0]] = 0;
        rf_end[avif.rid[0]]  = vif.cycle;
      end
    end
    // W beats go to the write-back whose AW is oldest with beats owed (W in AW order).
    if (avif.wvalid && avif.wready) begin
      int k;
      k = -1;
      for (int i = 0; i < WbN; i++) begin
        if (wb_aw[i] && wb_w[i] < Beats && (k < 0 || wb_aw_cycle[i] < wb_aw_cycle[k])) k = i;
      end
      if (k >= 0) wb_w[k]++;
    end
    for (int i = 0; i < WbN; i++) begin
      if (avif.awvalid && avif.awready && avif.awid == wb_id(i)) begin
        wb_aw[i]       = 1;
        wb_w[i]        = 0;
        wb_aw_cycle[i] = vif.cycle;
      end
      if (avif.bvalid && avif.bready && avif.bid == wb_id(i)) wb_aw[i] = 0;
    end
  endfunction

  // Prints the hits; fails when a state the run must reach was not reached.
  function automatic void report(bit require);
    string s;
    for (int i = 0; i < Mshrs; i++) begin
      $display("%s: coverage MSHR %0d idle %0d wait_crit %0d filling %0d hit_under_miss %0d", Name,
               i, hit_mshr[i][0], hit_mshr[i][1], hit_mshr[i][2], hit_mshr[i][3]);
    end
    $display("%s: coverage WBB empty %0d holding %0d draining %0d wait_b %0d", Name, hit_wbb[0],
             hit_wbb[1], hit_wbb[2], hit_wbb[3]);
    s = "";
    for (int b = 1; b < Beats; b++) s = {s, $sformatf(" %0d:%0d", b, hit_beats[b])};
    $display("%s: coverage fill buffer beats arrived%s; served before last %0d after last %0d",
             Name, s, hit_fb[1], hit_fb[2]);
    if (Mshrs > 1) $display("%s: coverage miss under miss %0d cycles", Name, hit_mum);
    if (WbN > 1) begin
      $display("%s: coverage WBB two lines held %0d, AW under the other's B wait %0d, %s %0d",
               Name, hit_wb2[0], hit_wb2[1], "B out of order", hit_wb2[2]);
    end
    if (!require) return;
    for (int i = 0; i < Mshrs; i++) begin
      for (int k = 0; k < 4; k++) begin
        if (hit_mshr[i][k] == 0) tb_fail(Name, $sformatf("MSHR %0d state %0d never reached", i, k));
      end
    end
    for (int k = 0; k < 4; k++) begin
      if (hit_wbb[k] == 0) tb_fail(Name, $sformatf("write-back buffer state %0d never reached", k));
    end
    if (hit_fb[1] == 0) tb_fail(Name, "no read served from the fill buffer before the last beat");
    for (int b = 1; b < Beats; b++) begin
      if (hit_beats[b] == 0) tb_fail(Name, $sformatf("fill buffer never held %0d beats", b));
    end
    if (Mshrs > 1 && hit_mum == 0) tb_fail(Name, "no miss under miss");
    for (int k = 0; k < 3; k++) begin
      if (WbN > 1 && hit_wb2[k] == 0) begin
        tb_fail(Name, $sformatf("two-line write-back state %0d never reached", k));
      end
    end
  endfunction
endclass : ib_dc_cov
