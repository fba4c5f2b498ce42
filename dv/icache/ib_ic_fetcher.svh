// ib_ic_fetcher: constrained-random fetch-side stimulus of ib_icache, within the rules of the
// fetch port (interfaces chapter) and the I-cache chapter: at most two requests live, a request
// made from the state at the start of the cycle (a slot freed by a response of the cycle is not
// reused in it), held last_cycle granted, sequential 64-bit blocks with random jumps; flushes with
// the redirect target requested in the flush cycle; maintenance pulses (invalidate-all as
// mcachectl or FENCE.I, line invalidate) and ic_en changes, each in a flush cycle as a commit
// redirect makes them; line rewrites of the memory image (mostly of a line whose fill is
// outstanding) followed by their invalidate; the
// tag-injection arm held last_cycle its done pulse and a few cycles more.
// Addresses: a pool of lines aliasing on 16 sets of AXI memory (hits, evictions), random AXI
// memory lines (cold misses), the AXI device region, addresses outside both (err), the
// PMP window without execute permission and the line before it (ib_ic_pmp_map). A restart
// asks for the following block too (double request), used by fetch or not (req_dbl_use_i);
// nonspec_i is random.
class ib_ic_fetcher;

  virtual ib_ic_fetch_if vif;
  ib_ic_fetch_checker chk;
  ib_ic_mem_model mem;
  ib_ic_axi_slave slv;  // for lines with a read outstanding (rewrites during a fill)
  int unsigned way_stride;  // bytes between lines of one set
  // Knobs (per mille per cycle, or percent)
  int unsigned req_pct = 85;
  int unsigned flush_pm = 25;
  int unsigned jump_pct = 8;
  int unsigned inval_all_pm = 1;
  int unsigned inval_line_pm = 3;
  int unsigned en_pm = 1;
  int unsigned rewrite_pm = 2;
  int unsigned inject_pm = 2;
  bit enable_traffic = 1'b1;
  // State
  bit [31:0] pc;
  bit user;
  bit pending;  // request presented and not yet granted
  bit [26:0] rewrite_q[$];  // rewritten lines still to invalidate
  int unsigned inject_hold;  // cycles the arm stays high after its done pulse
  bit inject_seen_done;
  int unsigned dbl_pct = 70;  // double request on a restart
  int unsigned use_pct = 85;  // fetch uses the following block of a double request
  int unsigned nonspec_pct = 60;
  bit dbl_q;  // the pending request is a restart's double request
  bit walk;  // a tag walk runs (after reset or an invalidate-all) until busy_o falls
  bit pulse_q;  // a maintenance pulse in the previous cycle
  // Statistics
  int unsigned n_flush;
  int unsigned n_inval_all;
  int unsigned n_inval_line;
  int unsigned n_en_toggle;
  int unsigned n_rewrite;
  int unsigned n_inject;

  function new(virtual ib_ic_fetch_if vif, ib_ic_fetch_checker chk, ib_ic_mem_model mem);
    this.vif   = vif;
    this.chk   = chk;
    this.mem   = mem;
    way_stride = ib_pkg::IbCfgDefault.IcacheBytes / ib_pkg::IbCfgDefault.IcacheWays;
  endfunction

  function bit [31:0] pool_line();
    return ib_pkg::IbCfgDefault.AxiMemBase + $urandom_range(7, 0) * way_stride +
        $urandom_range(15, 0) * 32;
  endfunction

  function bit [31:0] target();
    int unsigned        r;
    bit          [31:0] a;
    r = $urandom_range(99, 0);
    if (r < 72) a = pool_line();
    else if (r < 84) a = ib_pkg::IbCfgDefault.AxiMemBase + ($urandom() & 32'h00ff_ffe0);
    else if (r < 94) a = ib_pkg::IbCfgDefault.AxiDevBase + $urandom_range(63, 0) * 32;
    else if (r < 95) a = 32'h3000_0000 + $urandom_range(255, 0) * 32;
    else if (r < 96) a = ib_ic_pmp_map::win_base() + $urandom_range(15, 0) * 32;
    else if (r < 97) a = ib_ic_pmp_map::win_base() - 32;  // next line and upper block denied
    else a = ib_pkg::IbCfgDefault.DtcmBase + $urandom_range(255, 0) * 32;
    return a + 8 * $urandom_range(3, 0);
  endfunction

  function void redirect();
    pc   = target();
    user = ($urandom_range(9, 0) == 0);
  endfunction

  function void reset();
    pending = 1'b0;
    walk    = 1'b1;
    rewrite_q.delete();
  endfunction

  // Rising edge + 1 ps.
  function void drive();
    bit        flush;
    bit [26:0] l;
    vif.flush             = 1'b0;
    vif.ctl.ic_inval_all  = 1'b0;
    vif.ctl.ic_inval_line = 1'b0;
    if (!vif.rst_n) begin
      vif.req_valid  = 1'b0;
      vif.inject_arm = 1'b0;
      pending        = 1'b0;
      return;
    end
    flush = 1'b0;
    if (walk && !vif.busy && !pulse_q) walk = 1'b0;
    if (enable_traffic) begin
      // Maintenance and enable: in a flush cycle (commit redirect). A line invalidate is not
      // pulsed while another one runs (the refetch behind the CSR write that pulsed it cannot
      // commit a second one before it has finished); during a walk it may be (it is dropped).
      if ($urandom_range(999, 0) < inval_all_pm) begin
        vif.ctl.ic_inval_all = 1'b1;
        flush                = 1'b1;
        n_inval_all++;
        walk = 1'b1;
        rewrite_q.delete();
      end else if (!pulse_q && (!vif.busy || walk) && ($urandom_range(
              999, 0
          ) < inval_line_pm || (rewrite_q.size() > 0 && $urandom_range(
              99, 0
          ) < 25))) begin
        if (rewrite_q.size() > 0 && $urandom_range(3, 0) != 0) l = rewrite_q.pop_front();
        else l = pool_line() >> 5;
        vif.ctl.ic_inval_line = 1'b1;
        vif.ctl.ic_inval_addr = {l, 5'(8 * $urandom_range(3, 0))};
        flush                 = 1'b1;
        n_inval_line++;
      end else if ((vif.ctl.ic_en && $urandom_range(
              999, 0
          ) < en_pm) || (!vif.ctl.ic_en && $urandom_range(
              999, 0
          ) < 20 * en_pm)) begin
        vif.ctl.ic_en = !vif.ctl.ic_en;
        flush         = 1'b1;
        n_en_toggle++;
      end
      if ($urandom_range(999, 0) < rewrite_pm) begin
        bit [255:0] v;
        l = pool_line() >> 5;
        // Mostly a line being filled: its buffer must turn stale at the invalidate.
        if (slv != null && $urandom_range(99, 0) < 60) l = slv.filling_line(l);
        for (int k = 0; k < 8; k++) v[32*k+:32] = $urandom();
        mem.write_line(l, v);
        rewrite_q.push_back(l);
        n_rewrite++;
      end
      if ($urandom_range(999, 0) < flush_pm) flush = 1'b1;
    end
    pulse_q = vif.ctl.ic_inval_all || vif.ctl.ic_inval_line;
    if (flush) begin
      vif.flush = 1'b1;
      n_flush++;
      redirect();
      pending = 1'b0;
    end
    // Request: from the state at the start of the cycle (two live without a flush: none).
    if (!pending) begin
      if (enable_traffic && (flush || chk.live.size() < 2) && $urandom_range(99, 0) < req_pct) begin
        pending = 1'b1;
        dbl_q   = (flush || chk.live.size() == 0) && ($urandom_range(99, 0) < dbl_pct);
      end
    end
    vif.req_valid   = pending && (flush || chk.live.size() < 2);
    // A restart asks for the following block too (fetch chapter: the first request after a
    // restart); the PMP result of fetch's F1 check comes with the request.
    vif.req_dbl     = dbl_q;
    vif.req_dbl_use = ($urandom_range(99, 0) < use_pct);
    vif.req_deny    = ib_ic_pmp_map::in_window(pc);
    vif.nonspec     = ($urandom_range(99, 0) < nonspec_pct);
    vif.req.addr    = pc;
    vif.req.user    = user;
    // Tag injection arm.
    if (!vif.inject_arm) begin
      if (enable_traffic && $urandom_range(999, 0) < inject_pm) begin
        vif.inject_arm   = 1'b1;
        inject_seen_done = 1'b0;
        inject_hold      = $urandom_range(4, 0);
        n_inject++;
      end
    end else if (inject_seen_done) begin
      if (inject_hold == 0) vif.inject_arm = 1'b0;
      else inject_hold--;
    end
  endfunction

  // Falling edge: advance on a grant.
  function void sample ();
    if (vif.inject_done) inject_seen_done = 1'b1;
    if (vif.req_valid && vif.gnt) begin
      pending = 1'b0;
      if ($urandom_range(99, 0) < jump_pct) redirect();
      else pc = pc + 8;
    end
  endfunction

endclass : ib_ic_fetcher
