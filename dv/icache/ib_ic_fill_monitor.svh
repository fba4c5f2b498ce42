// ib_ic_fill_monitor: the fill buffers as seen on the fill interface (ib_icache to
// ib_axi_imaster) and the AXI pins, with covergroups of the fill-buffer states per kind, of the
// prefetch states and of the maintenance states (I-cache chapter, "Line fill buffers",
// "Prefetch", "Maintenance and enable"). A buffer is requested when its read enters the AR
// FIFO, filling from its AR handshake, streaming while fetch is answered from it before its last
// beat, complete at its last beat or expiry. Checks: an uncached transfer and a demand fill
// (WRAP not line-aligned) are issued only for the request in the lookup stage, not flushed in
// that cycle; a read enters the FIFO only for an ID not quarantined; no read in the PMP window
// without execute permission; a device read only after nonspec_i was high while its request
// was the oldest.
class ib_ic_fill_monitor;

  typedef enum int {
    ST_FREE      = 0,
    ST_REQUESTED = 1,
    ST_FILLING   = 2,
    ST_STREAMING = 3,
    ST_COMPLETE  = 4,
    ST_EXPIRED   = 5
  } st_e;
  typedef enum int {
    K_DEMAND   = 0,
    K_PREFETCH = 1,
    K_UNCACHED = 2
  } kind_e;
  typedef enum int {
    M_INIT_WALK       = 0,
    M_INVAL_ALL       = 1,
    M_INVAL_ALL_WALK  = 2,  // pulse during a walk: restart
    M_LINE_INVAL      = 3,
    M_LINE_INVAL_WALK = 4,  // pulse during a walk: dropped
    M_LINE_INVAL_FILL = 5,  // the line is being filled
    M_INVAL_ALL_FILL  = 6,  // fills outstanding
    M_WALK_DONE       = 7
  } maint_e;

  virtual ib_ic_fill_if fvif;
  virtual ib_ic_fetch_if vif;
  virtual ib_axi_if avif;
  ib_ic_fetch_checker chk;
  ib_ic_axi_slave slv;  // told the user bit of each read for its ARPROT check
  st_e st[4];
  kind_e kd[4];
  bit [31:0] fa[4];  // fill address
  bit busy_q;
  int unsigned hits[6][3];  // state x kind visits
  int unsigned mhits[8];
  int cv_s;  // sampled state
  int cv_k;  // sampled kind
  int cv_m;  // sampled maintenance state

  covergroup cg_lfb;
    cp_state: coverpoint cv_s {
      bins requested = {ST_REQUESTED};
      bins filling = {ST_FILLING};
      bins streaming = {ST_STREAMING};
      bins complete = {ST_COMPLETE};
      bins expired = {ST_EXPIRED};
    }
    cp_kind: coverpoint cv_k {
      bins demand = {K_DEMAND}; bins prefetch = {K_PREFETCH}; bins uncached = {K_UNCACHED};
    }
    x_state_kind: cross cp_state, cp_kind;
  endgroup

  covergroup cg_pf;
    cp_pf: coverpoint cv_s {
      bins issued = {ST_REQUESTED};
      bins filling = {ST_FILLING};
      bins streamed = {ST_STREAMING};
      bins complete = {ST_COMPLETE};
      bins expired = {ST_EXPIRED};
    }
  endgroup

  covergroup cg_maint;
    cp_maint: coverpoint cv_m {
      bins init_walk = {M_INIT_WALK};
      bins inval_all = {M_INVAL_ALL};
      bins inval_all_walk = {M_INVAL_ALL_WALK};
      bins line_inval = {M_LINE_INVAL};
      bins line_inval_walk = {M_LINE_INVAL_WALK};
      bins line_inval_fill = {M_LINE_INVAL_FILL};
      bins inval_all_fill = {M_INVAL_ALL_FILL};
      bins walk_done = {M_WALK_DONE};
    }
  endgroup

  function new(virtual ib_ic_fill_if fvif, virtual ib_ic_fetch_if vif, virtual ib_axi_if avif,
               ib_ic_fetch_checker chk);
    this.fvif = fvif;
    this.vif  = vif;
    this.avif = avif;
    this.chk  = chk;
    cg_lfb    = new();
    cg_pf     = new();
    cg_maint  = new();
    foreach (st[i]) st[i] = ST_FREE;
  endfunction

  function void fail(string msg);
    ib_common_tb_pkg::tb_fail("icache", $sformatf("cycle %0d: fill: %s", vif.cycle, msg));
  endfunction

  function void go(int id, st_e s);
    st[id] = s;
    hits[s][kd[id]]++;
    cv_s = s;
    cv_k = kd[id];
    cg_lfb.sample();
    if (kd[id] == K_PREFETCH) cg_pf.sample();
  endfunction

  function void maint(maint_e m);
    mhits[m]++;
    cv_m = m;
    cg_maint.sample();
  endfunction

  // An uncached or demand read for the live request in L (its user bit is checked).
  // a is a block of the request in L: its own, or the upper block of a double grant.
  function bit l_blk(bit [31:0] a);
    if (chk.live.size() == 0) return 1'b0;
    return a == chk.live[0].addr || (chk.live[0].dbl && a == chk.live[0].addr + 8);
  endfunction

  function bit kd_l(ib_icache_pkg::ic_fill_req_t r);
    if (chk.live.size() == 0) return 1'b0;
    if (r.burst == 2'b01) return r.addr[31:3] == chk.live[0].addr[31:3];
    return l_blk(r.addr) && r.addr[4:0] != 5'd0;
  endfunction

  function void reset();
    foreach (st[i]) st[i] = ST_FREE;
    busy_q = 1'b1;
    maint(M_INIT_WALK);
  endfunction

  function void sample ();
    bit        fire;
    bit [ 3:0] id;
    bit        l_live;
    bit [31:0] l_addr;
    bit        req_user;
    bit        l_user;
    if (!vif.rst_n) return;
    l_live = chk.live.size() > 0;
    l_addr = l_live ? chk.live[0].addr : 32'd0;
    // Maintenance
    if (vif.ctl.ic_inval_all) begin
      bit any;
      any = 1'b0;
      foreach (st[i]) if (st[i] == ST_FILLING || st[i] == ST_STREAMING) any = 1'b1;
      maint(busy_q ? M_INVAL_ALL_WALK : M_INVAL_ALL);
      if (any) maint(M_INVAL_ALL_FILL);
    end else if (vif.ctl.ic_inval_line) begin
      maint(busy_q && vif.busy ? M_LINE_INVAL_WALK : M_LINE_INVAL);
      foreach (st[i])
      if ((st[i] == ST_FILLING || st[i] == ST_STREAMING) && kd[i] != K_UNCACHED &&
            fa[i][31:5] == vif.ctl.ic_inval_addr[31:5])
        maint(M_LINE_INVAL_FILL);
    end
    if (busy_q && !vif.busy) maint(M_WALK_DONE);
    busy_q = vif.busy;
    // A read enters the AR FIFO.
    fire   = fvif.fill_valid && fvif.fill_ready;
    if (fire) begin
      id = fvif.fill_req.id;
      if (id >= 4) fail($sformatf("fill ID %0d", id));
      if (fvif.quarantine[id]) fail($sformatf("fill issued on quarantined ID %0d", id));
      fa[id] = fvif.fill_req.addr;
      if (slv != null) slv.id_user[id[1:0]] = fvif.fill_req.user;
      if (chk.trace)
        $display(
            "[%0d] fill id %0d addr %h len %0d burst %0d",
            vif.cycle,
            id,
            fvif.fill_req.addr,
            fvif.fill_req.len,
            fvif.fill_req.burst
        );
      req_user = fvif.fill_req.user;
      if (kd_l(fvif.fill_req)) begin
        l_user = chk.live[0].user;
        if (req_user != l_user)
          fail($sformatf("read of %h: user %b, request's %b", fvif.fill_req.addr, req_user, l_user
               ));
      end
      // PMP (I-cache chapter, "PMP and speculation"): no read of a block or line that is not
      // executable, whether for L, the upper block of a double grant or a prefetch.
      if (ib_ic_pmp_map::in_window(fvif.fill_req.addr))
        fail($sformatf("read of %h in the PMP window without execute permission", fvif.fill_req.addr
             ));
      // Device reads are not speculative: the buffer is taken only while nonspec_i is high.
      if (ib_pkg::ib_region(
              ib_pkg::IbCfgDefault, fvif.fill_req.addr
          ) == ib_pkg::REGION_AXIDEV && !(l_live && (chk.live[0].nonspec_seen || vif.nonspec)))
        fail($sformatf(
             "device read of %h without nonspec_i while its request was oldest", fvif.fill_req.addr
             ));
      if (fvif.fill_req.burst == 2'b01) begin
        kd[id] = K_UNCACHED;
        if (!l_live || vif.flush || fvif.fill_req.addr[31:3] != l_addr[31:3])
          fail($sformatf(
               "uncached read of %h: lookup stage %s%h%s",
               fvif.fill_req.addr,
               l_live ? "holds " : "empty ",
               l_addr,
               vif.flush ? ", flushed" : ""
               ));
      end else if (fvif.fill_req.addr[4:0] != 5'd0) begin
        kd[id] = K_DEMAND;
        if (!l_live || vif.flush || !l_blk(fvif.fill_req.addr))
          fail($sformatf(
               "demand fill of %h: lookup stage %s%h%s",
               fvif.fill_req.addr,
               l_live ? "holds " : "empty ",
               l_addr,
               vif.flush ? ", flushed" : ""
               ));
      end else begin
        kd[id] = (l_live && !vif.flush && l_blk(fvif.fill_req.addr)) ? K_DEMAND : K_PREFETCH;
      end
      go(id, ST_REQUESTED);
    end
    if (avif.arvalid && avif.arready && avif.arid < 4) go(avif.arid, ST_FILLING);
    // Streaming: fetch answered from a buffer that is still filling.
    if (vif.rsp_valid && l_live && !vif.rsp.err) begin
      foreach (st[i])
      if (st[i] == ST_FILLING && kd[i] != K_UNCACHED && fa[i][31:5] == l_addr[31:5])
        go(i, ST_STREAMING);
    end
    if (fvif.beat_valid && chk.trace)
      $display(
          "[%0d] beat id %0d err %b last %b", vif.cycle, fvif.beat.id, fvif.beat.err, fvif.beat.last
      );
    if (fvif.beat_valid && fvif.beat.last && fvif.beat.id < 4) go(fvif.beat.id, ST_COMPLETE);
    foreach (st[i]) if (fvif.expire[i]) go(i, ST_EXPIRED);
  endfunction

  // The bins every run must reach (an uncached buffer never streams: fetch takes its block
  // whole); a hole fails the run.
  function void final_check();
    for (int k = 0; k < 3; k++) begin
      for (int t = 1; t < 6; t++) begin
        if (hits[t][k] == 0 && !(k == K_UNCACHED && t == ST_STREAMING))
          fail($sformatf("coverage hole: state %0d of kind %0d never reached", t, k));
      end
    end
    foreach (mhits[m]) if (mhits[m] == 0) fail($sformatf("coverage hole: maintenance bin %0d", m));
    if (chk.n_rsp_dbl_fast == 0) fail("coverage hole: no double grant answered in F2");
    if (chk.n_rsp_lone == 0)
      fail("coverage hole: no double grant whose lower block was answered alone");
    if (chk.n_rsp_deny == 0) fail("coverage hole: no PMP-denied block");
  endfunction

  function string summary();
    string s;
    s = "";
    for (int k = 0; k < 3; k++) begin
      s = {s, $sformatf(" %s:", k == 0 ? "demand" : (k == 1 ? "prefetch" : "uncached"))};
      for (int t = 1; t < 6; t++) s = {s, $sformatf(" %0d", hits[t][k])};
    end
    s = {s, " | maint:"};
    foreach (mhits[m]) s = {s, $sformatf(" %0d", mhits[m])};
    return s;
  endfunction

endclass : ib_ic_fill_monitor
