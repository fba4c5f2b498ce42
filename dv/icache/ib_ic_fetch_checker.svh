// ib_ic_fetch_checker: checker of the fetch port, from the I-cache chapter ("Fetch port",
// "The flush", "Errors") and the fetch port rules of the interfaces chapter. It keeps the
// granted requests in grant order and, at every falling edge:
// - a response needs a live request, comes at least one cycle after its grant and answers the
//   oldest; a used double grant (dbl_gnt_o with req_dbl_use_i) is answered with its following
//   block (rsp_hi_valid_o) or without it, the following block then being the oldest live
//   request; rsp_hi_valid_o only for a used double; rdata is the reference memory's block (or a
//   version still allowed) unless err;
//   err only for a block outside AXI memory and device (always err there) or for a block an
//   error beat or a timed-out transaction covered; corr and uncorr zero;
// - the flush abandons every live request not answered in its cycle;
// - at most two requests live; no grant in a maintenance pulse cycle; idle_o registered: high
//   exactly when no request was live at the start of the cycle;
// - progress: the oldest request is answered within max_wait cycles (or flushed).
class ib_ic_fetch_checker;

  virtual ib_ic_fetch_if vif;
  ib_ic_mem_model mem;
  mailbox #(ib_ic_blk_err) blk_mb;
  ib_ic_req live[$];
  longint unsigned err_until[bit [28:0]];  // block address -> last cycle err is allowed
  int unsigned max_wait = 20000;
  // Statistics
  int unsigned n_gnt;
  int unsigned n_rsp;
  int unsigned n_err_rsp;
  int unsigned n_flushed;
  int unsigned n_rsp_dev;
  int unsigned n_rsp_none;
  int unsigned n_rsp_old;
  int unsigned n_rsp_deny;
  int unsigned n_rsp_dbl;  // used double grants answered with both blocks
  int unsigned n_rsp_dbl_fast;  // both blocks answered in the cycle after the grant
  int unsigned n_rsp_lone;  // used double grants whose lower block was answered alone
  int unsigned lat_hist[int unsigned];  // response latency (cycles after the grant) -> count
  int unsigned n_rsp_with_gnt;  // response and grant in one cycle

  bit trace;  // +ic_trace: one line per grant, response and flush

  function new(virtual ib_ic_fetch_if vif, ib_ic_mem_model mem, mailbox#(ib_ic_blk_err) blk_mb);
    trace       = $test$plusargs("ic_trace");
    this.vif    = vif;
    this.mem    = mem;
    this.blk_mb = blk_mb;
  endfunction

  function void fail(string msg);
    ib_common_tb_pkg::tb_fail("icache", $sformatf("cycle %0d: fetch: %s", vif.cycle, msg));
  endfunction

  function void reset();
    live.delete();
  endfunction

  function int unsigned lat_count(int unsigned lo, int unsigned hi);
    int unsigned n;
    n = 0;
    foreach (lat_hist[l]) if (l >= lo && l <= hi) n += lat_hist[l];
    return n;
  endfunction

  // One block of a response: a the block address, r the response, what names it in messages.
  function void check_blk(ib_ic_req q, bit [31:0] a, ib_pkg::ib_mem_rsp_t r, string what);
    ib_pkg::ib_region_e rg;
    bit                 err_ok;
    rg = ib_pkg::ib_region(ib_pkg::IbCfgDefault, a);
    if (r.corr != 2'b00 || r.uncorr != 2'b00)
      fail($sformatf("%s %h: corr %b uncorr %b (always zero)", what, a, r.corr, r.uncorr));
    if (rg != ib_pkg::REGION_AXIMEM && rg != ib_pkg::REGION_AXIDEV) begin
      if (!r.err) fail($sformatf("%s %h outside AXI memory and device without err", what, a));
      n_rsp_none++;
      return;
    end
    if (ib_ic_pmp_map::in_window(a)) begin
      if (!r.err) fail($sformatf("%s %h (PMP: not executable) without err", what, a));
      n_rsp_deny++;
      return;
    end
    if (rg == ib_pkg::REGION_AXIDEV) n_rsp_dev++;
    err_ok = err_until.exists(a[31:3]) && err_until[a[31:3]] >= vif.cycle;
    if (r.err) begin
      if (!err_ok)
        fail($sformatf(
             "%s %h (granted cycle %0d) answered with err; no error beat or timeout",
             what,
             a,
             q.gnt_cycle
             ));
      n_err_rsp++;
      return;
    end
    if (!mem.allowed(a, r.rdata))
      fail($sformatf(
           "%s %h (granted cycle %0d): rdata %h, expected %h",
           what,
           a,
           q.gnt_cycle,
           r.rdata,
           mem.block(
               a
           )
           ));
    if (r.rdata != mem.block(a)) n_rsp_old++;
  endfunction

  function void check_rsp(ib_ic_req q);
    ib_pkg::ib_mem_rsp_t r;
    ib_ic_req            u;
    r = vif.rsp;
    check_blk(q, q.addr, r, "block");
    if (vif.rsp_hi_valid && !q.dbl)
      fail($sformatf("rsp_hi_valid_o for block %h without a used double grant", q.addr));
    if (q.dbl && vif.rsp_hi_valid) begin
      r = vif.rsp_hi;
      check_blk(q, q.addr + 8, r, "upper block");
      n_rsp_dbl++;
      if (vif.cycle == q.gnt_cycle + 1) n_rsp_dbl_fast++;
    end else if (q.dbl) begin
      // The following block is owed as the next response.
      u              = new(q.addr + 8, q.user, q.gnt_cycle, q.ic_en);
      u.nonspec_seen = q.nonspec_seen;
      live.push_front(u);
      n_rsp_lone++;
    end
  endfunction

  // Double grant (I-cache chapter, "Double grant"): a cacheable double request entering L (the
  // unit idle or flushed in this cycle) whose following block lies in the same 4 KiB.
  function bit dbl_expected();
    bit        cacheable;
    bit [31:0] a;
    a = vif.req.addr;
    cacheable = ib_pkg::ib_region(ib_pkg::IbCfgDefault, a) == ib_pkg::REGION_AXIMEM &&
        vif.ctl.ic_en;
    return vif.req_dbl && cacheable && (vif.flush || live.size() == 0) && (a[11:3] != 9'h1ff);
  endfunction

  function void sample ();
    ib_ic_blk_err n;
    ib_ic_req     q;
    bit           pulse;
    bit           req_user;
    bit           req_en;
    bit           dbl_exp;
    while (blk_mb.try_get(
        n
    )) begin
      if (!err_until.exists(n.addr[31:3]) || err_until[n.addr[31:3]] < n.last_cycle)
        err_until[n.addr[31:3]] = n.last_cycle;
    end
    if (!vif.rst_n) begin
      live.delete();
      return;
    end
    dbl_exp = dbl_expected();  // from the requests live at the start of the cycle
    if (vif.dbl_gnt && !vif.gnt) fail("dbl_gnt_o without gnt_o");
    if (vif.req_valid && vif.gnt && (vif.dbl_gnt != dbl_exp))
      fail($sformatf(
           "request %h (double request %b, ic_en %b, %0d live, flush %b): dbl_gnt_o %b",
           vif.req.addr,
           vif.req_dbl,
           vif.ctl.ic_en,
           live.size(),
           vif.flush,
           vif.dbl_gnt
           ));
    if (vif.idle !== (live.size() == 0))
      fail($sformatf("idle_o %b with %0d requests live", vif.idle, live.size()));
    if (live.size() > 0 && vif.cycle - live[0].gnt_cycle > max_wait)
      fail($sformatf(
           "block %h granted cycle %0d not answered after %0d cycles",
           live[0].addr,
           live[0].gnt_cycle,
           max_wait
           ));
    if (vif.rsp_valid) begin
      if (live.size() == 0) fail("response without a live request");
      q = live.pop_front();
      if (trace)
        $display("[%0d] rsp %h err %b data %h", vif.cycle, q.addr, vif.rsp.err, vif.rsp.rdata);
      if (q.gnt_cycle >= vif.cycle) fail("response in the grant cycle");
      check_rsp(q);
      n_rsp++;
      lat_hist[int'(vif.cycle-q.gnt_cycle)]++;
      if (vif.gnt && vif.req_valid) n_rsp_with_gnt++;
    end
    if (vif.flush) begin
      if (trace) $display("[%0d] flush (%0d live)", vif.cycle, live.size());
      n_flushed += live.size();
      live.delete();
    end
    pulse = vif.ctl.ic_inval_all || vif.ctl.ic_inval_line;
    if (vif.gnt && pulse) fail("grant in a maintenance pulse cycle");
    // Old versions of a rewritten line stop being allowed with its invalidate (after the
    // responses of the pulse cycle, which fetch drops with the flush).
    if (vif.ctl.ic_inval_all) mem.inval_all();
    else if (vif.ctl.ic_inval_line) mem.inval_line(vif.ctl.ic_inval_addr[31:5]);
    if (vif.req_valid && vif.gnt) begin
      if (live.size() >= 2) fail("third request granted");
      // One-bit fields through locals: Verilator 5.052 passed vif.req.user straight to the
      // constructor without masking off the address bits above it.
      req_user = vif.req.user;
      req_en   = vif.ctl.ic_en;
      q        = new(vif.req.addr, req_user, vif.cycle, req_en);
      q.dbl    = vif.dbl_gnt && vif.req_dbl_use;
      live.push_back(q);
      if (trace) $display("[%0d] gnt %h user %b ic_en %b", vif.cycle, q.addr, q.user, q.ic_en);
      n_gnt++;
    end
    if (live.size() > 0 && vif.nonspec) live[0].nonspec_seen = 1'b1;
  endfunction

endclass : ib_ic_fetch_checker
