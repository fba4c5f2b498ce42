// ib_excl_ref_monitor: reference for the exclusive accesses of the AXI slave port into the TCMs,
// written from the AMBA AXI4 specification ("Exclusive accesses") and the TCM chapter's rules:
// one monitor per ID group (ID mod Cfg.ExclMonitors), an exclusive read of 1, 2, 4, 8 or 16
// beats, at most 128 bytes and aligned to its total sets its monitor to the 32-byte granule of
// its start (the aligned 64- or 128-byte block when larger) and answers EXOKAY; an exclusive write
// succeeds (EXOKAY, written) only while its monitor holds its ID and region, else OKAY and
// nothing written; a write to the region by any other burst or by the core clears it.
// It watches the slave port's handshakes, the slave's TCM write notifications (probe
// dma_wr_valid: the cycle after a beat's grant) and the core's TCM write grants (ib_tcm_wr_if),
// with the cycle of each, and judges every response when it arrives:
// - reads: EXOKAY on every beat of a legal exclusive read, OKAY otherwise;
// - an exclusive write must fail (OKAY) when it breaks the rules, when its ID's last exclusive
//   read had another region, or when between that read's last R beat and the write's AW
//   handshake the region was written (a core write granted, another burst's beat notified) or
//   another ID of the group completed an exclusive read; it must succeed (EXOKAY) when from that
//   read's AR to the write's B nothing touched the region or the group (no core write, no other
//   write burst to the region in flight, no other exclusive read of the group); in between,
//   either answer is allowed;
// - atomicity of a success: no core write granted and no other beat notified in the region from
//   the read's last R beat to the cycle its own first beat was granted (wrong success).
// No error injection: SLVERR is never expected. Counts of each outcome are kept for the test.
class ib_excl_ref_monitor;

  typedef struct {
    bit [3:0]        id;
    bit [31:0]       addr;
    bit [7:0]        len;
    bit [2:0]        size;
    bit              lock;
    bit              legal;
    bit [31:7]       blk;      // 128-byte block of the region
    bit [1:0]        gsel;     // granule index in the block (bits 6:5)
    bit [1:0]        xmask;    // granule bits ignored (64-byte: 01, 128-byte: 11)
    longint unsigned t_a;      // address handshake
    longint unsigned t_end;    // last R beat or B (0: in flight)
    int unsigned     n_beats;
    bit              wrote;    // a write burst that wrote the TCM (normal, or EXOKAY)
  } burst_t;

  ib_axi_pkg::ib_axi_vif axi;
  virtual ib_probe_if probe;
  virtual ib_tcm_wr_if tw;
  ib_pkg::ib_cfg_t cfg;
  int unsigned n_mon;
  bit enable = 1'b1;
  bit failed;
  string fail_msg;

  // Counts
  int unsigned n_ex_rd;  // legal exclusive reads (EXOKAY)
  int unsigned n_viol_rd;  // exclusive reads breaking the rules (OKAY)
  int unsigned n_ex_ok;  // exclusive writes answered EXOKAY
  int unsigned n_must_ok;  // of them, no other access in the window (EXOKAY required)
  int unsigned n_must_fail;  // exclusive writes OKAY required
  int unsigned n_fail_rule;  // of them: rules broken
  int unsigned n_fail_region;  // no exclusive read of this ID with this region
  int unsigned n_fail_core;  // region written by the core between read and write
  int unsigned n_fail_slave;  // region written by another burst between read and write
  int unsigned n_fail_repl;  // monitor taken by another ID of the group
  int unsigned n_either;  // a race in the window: either answer allowed
  int unsigned n_either_ok;  // of them answered EXOKAY
  int unsigned n_core_wr;  // core writes seen in the watched windows

  local burst_t rd_q[16][$];  // reads in flight per ID, in AR order
  local burst_t wr_q[16][$];  // writes waiting for B per ID, in AW order
  local burst_t last_rd[16];  // last legal exclusive read of each ID (completed)
  local bit has_rd[16];
  local burst_t grp_rd[$];  // legal exclusive reads (any ID), AR order, recent
  local burst_t wr_hist[$];  // write bursts after their B, recent
  local burst_t wr_fly[$];  // write bursts between AW and B
  local longint unsigned core_wr[bit [31:5]][$];  // grant cycles of core writes per granule
  local longint unsigned sl_wr[bit [31:5]][$];  // notification cycles per granule
  local bit [31:0] sl_wr_word[longint unsigned];  // word address notified, per cycle

  function new(ib_axi_pkg::ib_axi_vif axi, virtual ib_probe_if probe, virtual ib_tcm_wr_if tw,
               ib_pkg::ib_cfg_t cfg);
    this.axi   = axi;
    this.probe = probe;
    this.tw    = tw;
    this.cfg   = cfg;
    n_mon      = cfg.ExclMonitors;
  endfunction

  local function void fail(string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = msg;
    end
    $display("[%0d] exclusive reference monitor: %s", probe.cycle, msg);
  endfunction

  // AMBA AXI4 exclusive access restrictions: 1 to 16 beats, a power of two; a power-of-two number
  // of bytes up to 128; the address aligned to the total number of bytes. The burst must also
  // lie in one TCM (ITCM or DTCM window; the tests use no other address).
  local function void classify(ref burst_t b);
    int unsigned beats = 32'(b.len) + 1;
    int unsigned total = beats << b.size;
    b.legal = (beats <= 16) && ((beats & (beats - 1)) == 0) && (total <= 128) &&
        ((b.addr & (total - 1)) == 0);
    b.blk = b.addr[31:7];
    b.gsel = b.addr[6:5];
    b.xmask = (total > 64) ? 2'b11 : (total > 32) ? 2'b01 : 2'b00;
  endfunction

  // The granules of a burst's exclusive region.
  local function void granules(burst_t b, ref bit [31:5] g[$]);
    g.delete();
    for (int unsigned k = 0; k < 4; k++) begin
      bit [1:0] s = 2'(k);
      if (((s ^ b.gsel) & ~b.xmask) == 0) g.push_back({b.blk, s});
    end
  endfunction

  local function bit same_region(burst_t a, burst_t b);
    return a.blk == b.blk && a.gsel == b.gsel && a.xmask == b.xmask;
  endfunction

  // A write burst's byte range overlaps the region of r (any of its granules).
  local function bit wr_overlaps(burst_t w, burst_t r);
    bit [31:5] g                                          [$];
    bit [31:0] lo = w.addr & ~32'((1 << w.size) - 1);
    bit [31:0] hi = lo + ((32'(w.len) + 1) << w.size) - 1;
    granules(r, g);
    foreach (g[i]) begin
      bit [31:0] glo = {g[i], 5'b0};
      if (lo <= glo + 31 && glo <= hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Any event cycle t of the listed granules with lo <= t <= hi.
  local function bit any_in(ref longint unsigned ev[bit [31:5]][$], input bit [31:5] g[$],
                            input longint unsigned lo, input longint unsigned hi,
                            output longint unsigned at);
    foreach (g[i]) begin
      if (!ev.exists(g[i])) continue;
      for (int k = ev[g[i]].size() - 1; k >= 0; k--) begin
        longint unsigned t = ev[g[i]][k];
        if (t < lo) break;
        if (t <= hi) begin
          at = t;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  local function void on_ar();
    burst_t b;
    b.id    = axi.arid;
    b.addr  = axi.araddr;
    b.len   = axi.arlen;
    b.size  = axi.arsize;
    b.lock  = axi.arlock === 1'b1;
    b.t_a   = probe.cycle;
    b.t_end = 0;
    classify(b);
    rd_q[b.id].push_back(b);
  endfunction

  local function void on_r();
    burst_t       b;
    bit     [1:0] exp;
    if (rd_q[axi.rid].size() == 0) begin
      fail($sformatf("R beat of ID %0d without a read", axi.rid));
      return;
    end
    b   = rd_q[axi.rid][0];
    exp = (b.lock && b.legal) ? ib_pkg::AXI_RESP_EXOKAY : ib_pkg::AXI_RESP_OKAY;
    if (axi.rresp !== exp) begin
      fail($sformatf(
           "%s read ID %0d addr %h len %0d size %0d beat %0d: RRESP %0d, expected %0d",
           b.lock ? "exclusive" : "normal",
           b.id,
           b.addr,
           b.len,
           b.size,
           b.n_beats,
           axi.rresp,
           exp
           ));
    end
    b.n_beats++;
    rd_q[axi.rid][0] = b;
    if (b.n_beats == 32'(b.len) + 1) begin
      void'(rd_q[axi.rid].pop_front());
      b.t_end = probe.cycle;
      if (b.lock && b.legal) begin
        n_ex_rd++;
        last_rd[b.id] = b;
        has_rd[b.id]  = 1'b1;
        grp_rd.push_back(b);
        if (grp_rd.size() > 64) void'(grp_rd.pop_front());
      end else if (b.lock) begin
        n_viol_rd++;
      end
    end
  endfunction

  local function void on_aw();
    burst_t b;
    b.id    = axi.awid;
    b.addr  = axi.awaddr;
    b.len   = axi.awlen;
    b.size  = axi.awsize;
    b.lock  = axi.awlock === 1'b1;
    b.t_a   = probe.cycle;
    b.t_end = 0;
    b.wrote = !b.lock;
    classify(b);
    wr_q[b.id].push_back(b);
    wr_fly.push_back(b);
  endfunction

  // The exclusive write w has its B with response resp: the judgement.
  local function void judge(burst_t w, bit [1:0] resp);
    burst_t                 r;
    bit              [31:5] g         [$];
    bit                     must_fail;
    bit                     may_fail;
    string                  why;
    longint unsigned        at;
    longint unsigned        t_first;
    bit                     found;
    if (!w.legal) begin
      must_fail = 1'b1;
      why       = "rules broken";
      n_fail_rule++;
    end else if (!has_rd[w.id] || !same_region(last_rd[w.id], w)) begin
      must_fail = 1'b1;
      why       = "no exclusive read of this ID and region before it";
      n_fail_region++;
    end else if (last_rd[w.id].t_end >= w.t_a) begin
      // The read ended after the write's AW (not issued by the tests): no judgement.
      may_fail = 1'b1;
      n_either++;
    end else begin
      r = last_rd[w.id];
      granules(r, g);
      // Definite clears: after the read's last beat, before the write's decision (its AW).
      if (w.t_a > 1 && any_in(core_wr, g, r.t_end + 1, w.t_a - 2, at)) begin
        must_fail = 1'b1;
        why       = $sformatf("core write at cycle %0d", at);
        n_fail_core++;
      end else if (any_in(sl_wr, g, r.t_end + 1, w.t_a - 1, at)) begin
        must_fail = 1'b1;
        why       = $sformatf("slave write beat at cycle %0d", at);
        n_fail_slave++;
      end else begin
        foreach (grp_rd[i]) begin
          burst_t o = grp_rd[i];
          if (o.id != w.id && (o.id % n_mon) == (w.id % n_mon) && o.t_a > r.t_a &&
              o.t_end < w.t_a) begin
            must_fail = 1'b1;
            why       = $sformatf("monitor taken by ID %0d (AR at cycle %0d)", o.id, o.t_a);
          end
        end
        if (must_fail) n_fail_repl++;
      end
      // Possible clears: anything touching the region or the group from the read's AR to B.
      may_fail = must_fail || any_in(core_wr, g, r.t_a - 2, probe.cycle, at);
      foreach (wr_hist[i]) begin
        if (wr_hist[i].wrote && wr_hist[i].t_end + 2 >= r.t_a && wr_overlaps(wr_hist[i], r))
          may_fail = 1'b1;
      end
      foreach (wr_fly[i]) begin
        if (wr_fly[i].t_a != w.t_a && wr_overlaps(wr_fly[i], r)) may_fail = 1'b1;
      end
      foreach (grp_rd[i]) begin
        if (grp_rd[i].id != w.id && (grp_rd[i].id % n_mon) == (w.id % n_mon) &&
            grp_rd[i].t_a > r.t_a)
          may_fail = 1'b1;
      end
      for (int unsigned id = 0; id < 16; id++) begin
        foreach (rd_q[id][i]) begin
          if (id != w.id && (id % n_mon) == (w.id % n_mon) && rd_q[id][i].lock) may_fail = 1'b1;
        end
      end
      if (!may_fail) n_must_ok++;
      else if (!must_fail) n_either++;
    end
    if (must_fail) n_must_fail++;
    if (must_fail && resp != ib_pkg::AXI_RESP_OKAY) begin
      fail($sformatf(
           "exclusive write ID %0d addr %h len %0d size %0d: BRESP %0d, OKAY expected (%s)",
           w.id,
           w.addr,
           w.len,
           w.size,
           resp,
           why
           ));
      return;
    end
    if (!must_fail && !may_fail && resp != ib_pkg::AXI_RESP_EXOKAY) begin
      fail($sformatf(
           {
             "exclusive write ID %0d addr %h len %0d size %0d: BRESP %0d, EXOKAY ",
             "expected (read at AR %0d, last beat %0d; nothing else in the region)"
           },
           w.id,
           w.addr,
           w.len,
           w.size,
           resp,
           r.t_a,
           r.t_end
           ));
      return;
    end
    if (resp != ib_pkg::AXI_RESP_EXOKAY && resp != ib_pkg::AXI_RESP_OKAY) begin
      fail($sformatf("exclusive write ID %0d addr %h: BRESP %0d", w.id, w.addr, resp));
      return;
    end
    if (resp != ib_pkg::AXI_RESP_EXOKAY) return;
    n_ex_ok++;
    if (!w.legal || !has_rd[w.id]) return;  // (must-fail answered EXOKAY is reported above)
    r = last_rd[w.id];
    granules(r, g);
    if (may_fail) n_either_ok++;
    // Atomicity: its first beat's notification at the start word, after its AW.
    found = 1'b0;
    begin
      if (sl_wr.exists(w.addr[31:5])) begin
        foreach (sl_wr[w.addr[31:5]][k]) begin
          longint unsigned t = sl_wr[w.addr[31:5]][k];
          if (!found && t > w.t_a && sl_wr_word.exists(
                  t
              ) && sl_wr_word[t][31:3] == w.addr[31:3]) begin
            t_first = t;
            found   = 1'b1;
          end
        end
      end
    end
    if (!found) begin
      fail($sformatf(
           "exclusive write ID %0d addr %h: EXOKAY but no beat reached the TCM", w.id, w.addr));
      return;
    end
    if (t_first >= 2 && any_in(core_wr, g, r.t_end, t_first - 2, at)) begin
      fail($sformatf(
           {
             "exclusive write ID %0d addr %h: EXOKAY, but a core write to the region ",
             "was granted at cycle %0d, after the exclusive read's last beat (%0d) and ",
             "before the write's first beat (granted at %0d)"
           },
           w.id,
           w.addr,
           at,
           r.t_end,
           t_first - 1
           ));
      return;
    end
    if (any_in(sl_wr, g, r.t_end + 1, t_first - 1, at)) begin
      fail($sformatf(
           {
             "exclusive write ID %0d addr %h: EXOKAY, but another write beat reached ",
             "the region at cycle %0d, between the exclusive read (%0d) and the ",
             "write's first beat (%0d)"
           },
           w.id,
           w.addr,
           at,
           r.t_end,
           t_first
           ));
    end
  endfunction

  local function void on_b();
    burst_t w;
    if (wr_q[axi.bid].size() == 0) begin
      fail($sformatf("B of ID %0d without a write", axi.bid));
      return;
    end
    w       = wr_q[axi.bid].pop_front();
    w.t_end = probe.cycle;
    foreach (wr_fly[i]) begin
      if (wr_fly[i].t_a == w.t_a) begin
        wr_fly.delete(i);
        break;
      end
    end
    if (w.lock) begin
      judge(w, axi.bresp);
      w.wrote = axi.bresp == ib_pkg::AXI_RESP_EXOKAY;
      // The ID's monitor is spent by its write only as far as a write clears it: a second
      // exclusive write of the same pair is judged by the same read (the clear by its own
      // success makes it fail: must-fail by the slave beat above).
    end else if (axi.bresp !== ib_pkg::AXI_RESP_OKAY) begin
      fail($sformatf("normal write ID %0d addr %h: BRESP %0d", w.id, w.addr, axi.bresp));
    end
    wr_hist.push_back(w);
    if (wr_hist.size() > 64) void'(wr_hist.pop_front());
  endfunction

  // One core cycle, at the rising edge.
  function void sample ();
    if (!enable || probe.rst_n !== 1'b1) return;
    for (int p = 0; p < 3; p++) begin
      if (tw.wr_valid[p] === 1'b1) begin
        core_wr[tw.wr_addr[p][31:5]].push_back(probe.cycle);
        n_core_wr++;
      end
    end
    if (probe.dma_wr_valid === 1'b1) begin
      sl_wr[probe.dma_wr_addr[31:5]].push_back(probe.cycle);
      sl_wr_word[probe.cycle] = probe.dma_wr_addr;
    end
    if (axi.arvalid === 1'b1 && axi.arready === 1'b1) on_ar();
    if (axi.rvalid === 1'b1 && axi.rready === 1'b1) on_r();
    if (axi.awvalid === 1'b1 && axi.awready === 1'b1) on_aw();
    if (axi.bvalid === 1'b1 && axi.bready === 1'b1) on_b();
  endfunction

  task run();
    forever begin
      @(posedge probe.clk);
      sample ();
    end
  endtask

  function string report();
    return $sformatf(
        {
          "exclusive reads %0d (rule breakers %0d); exclusive writes EXOKAY %0d ",
          "(EXOKAY required %0d), OKAY required %0d (rules %0d, region %0d, core ",
          "write %0d, slave write %0d, monitor taken %0d), races either way %0d ",
          "(EXOKAY %0d); core TCM writes %0d"
        },
        n_ex_rd,
        n_viol_rd,
        n_ex_ok,
        n_must_ok,
        n_must_fail,
        n_fail_rule,
        n_fail_region,
        n_fail_core,
        n_fail_slave,
        n_fail_repl,
        n_either,
        n_either_ok,
        n_core_wr
    );
  endfunction

endclass : ib_excl_ref_monitor
