// ib_dc_rd_agent: the LSU's read port as the bench drives it, with its checker. Random loads to
// read-write and read-only lines, directed loads and LRs; rd_live low for reads whose uop is
// flushed after the grant, rd_deny for PMP-denied reads (from the cycle after the grant to the
// answer), rd_oldest from a random cycle on. Checks: one answer per grant, in order, at least
// one cycle after the grant; both halves alike; data one of the values the reference allows;
// err only for a flushed or denied read or a failed bus read of the word; corr/uncorr only where
// the test armed an injection. A random request may be held for a cycle (rd_spec high, rd_valid
// low, as the LSU's EX read held by a stall): the cache then reads ahead without a lookup.
class ib_dc_rd_agent;
  virtual ib_dc_lsu_if vif;
  ib_dc_cfg cfg;
  ib_dc_ref refm;
  ib_dc_axi_slave slv;
  ib_dc_rd_txn outst[$];
  ib_dc_rd_txn cur;  // the request on the port
  mailbox #(ib_dc_rd_txn) done_mbx;  // answered reads, to the coverage
  bit ecc_ok;  // corrected answers allowed (an injection was armed)
  bit uncorr_ok;  // uncorrectable answers allowed
  logic [31:0] force_addr[$];  // directed reads, issued before random ones
  bit force_lock[$];  // per directed read: an LR (lock set); none left: a load
  int unsigned n_rd;
  int unsigned n_err;
  int unsigned n_killed;
  int unsigned n_corr;
  int unsigned n_uncorr;
  // The last answer, for directed tests
  ib_mem_rsp_t last_rsp;
  logic [31:0] last_addr;
  longint unsigned last_cycle;
  longint unsigned last_gnt;
  // Sampled
  bit gnt_s;
  bit rsp_s;
  ib_mem_rsp_t rsp_v;

  function new(virtual ib_dc_lsu_if vif, ib_dc_cfg cfg, ib_dc_ref refm, ib_dc_axi_slave slv);
    this.vif  = vif;
    this.cfg  = cfg;
    this.refm = refm;
    this.slv  = slv;
    done_mbx  = new();
  endfunction

  function automatic void fail(string what);
    tb_fail(Name, $sformatf("cycle %0d read port: %s", vif.cycle, what));
  endfunction

  function automatic void reset();
    outst.delete();
    cur           = null;
    vif.rd_valid  = 1'b0;
    vif.rd_spec   = 1'b0;
    vif.rd_deny   = 1'b0;
    vif.rd_live   = 1'b1;
    vif.rd_oldest = 1'b1;
  endfunction

  function automatic bit idle();
    return outst.size() == 0 && cur == null && force_addr.size() == 0;
  endfunction

  function automatic ib_dc_rd_txn new_read();
    ib_dc_rd_txn t;
    t = new();
    if (force_addr.size() != 0) begin
      t.addr   = force_addr.pop_front();
      t.forced = 1'b1;
      t.lock   = force_lock.size() != 0 ? force_lock.pop_front() : 1'b0;
    end else begin
      t.addr = ($urandom_range(99) < cfg.ro_pct ? cfg.ro_line() : cfg.rw_line()) +
          4 * $urandom_range(7);
      t.kill = $urandom_range(99) < cfg.kill_pct;
      t.deny = outst.size() == 0 && $urandom_range(99) < cfg.deny_pct;
    end
    t.addr[1:0] = $urandom_range(3) & (($urandom_range(1)) ? 2'b00 : 2'b11);
    return t;
  endfunction

  function automatic void sample ();
    gnt_s = vif.rd_valid && vif.rd_gnt;
    rsp_s = vif.rd_rsp_valid;
    rsp_v = vif.rd_rsp;
    if (!vif.rst_n) return;
    if (rsp_s) check_rsp();
    if (gnt_s) begin
      cur.gnt_cycle    = vif.cycle;
      cur.kill_cycle   = vif.cycle + 1 + $urandom_range(6);
      cur.oldest_cycle = vif.cycle + $urandom_range(3) * $urandom_range(4);
      cur.uncached     = !vif.ctl.dc_en;
      // A read behind a PMP-denied one is on the wrong path (the trap flushes it).
      foreach (outst[k])
      if (outst[k].deny) begin
        cur.kill   = 1'b1;
        cur.killed = 1'b1;
      end
      refm.open_read(cur);
      outst.push_back(cur);
      n_rd++;
      cur = null;
    end
  endfunction

  function automatic void check_rsp();
    ib_dc_rd_txn t;
    bit          ok;
    if (outst.size() == 0) fail("answer with no read outstanding");
    t = outst.pop_front();
    refm.close_read(t);
    if (vif.cycle <= t.gnt_cycle) fail("answer in the grant cycle");
    last_rsp   = rsp_v;
    last_addr  = t.addr;
    last_cycle = vif.cycle;
    last_gnt   = t.gnt_cycle;
    if (t.killed) n_killed++;
    trace(t.addr, vif.cycle, $sformatf(
          "read granted %0d answered %h err %0d killed %0d",
          t.gnt_cycle,
          rsp_v.rdata[31:0],
          rsp_v.err,
          t.killed
          ));
    if (rsp_v.err) begin
      n_err++;
      if (!(t.killed || t.deny || uncorr_ok || slv.rd_err_ok(t.addr, t.gnt_cycle, vif.cycle))) begin
        fail($sformatf(
             "read of %h granted in cycle %0d answered err (live, not denied, %s)",
             t.addr,
             t.gnt_cycle,
             "no bus error"
             ));
      end
    end else if (rsp_v.uncorr != 2'b00) begin
      n_uncorr++;
      if (!uncorr_ok) fail($sformatf("read of %h: uncorrectable flags %b", t.addr, rsp_v.uncorr));
    end else begin
      if (rsp_v.corr != 2'b00) begin
        n_corr++;
        if (!ecc_ok) fail($sformatf("read of %h: corrected flags %b", t.addr, rsp_v.corr));
      end
      if (t.deny && !t.killed) fail($sformatf("PMP-denied read of %h answered with data", t.addr));
      if (rsp_v.rdata[31:0] !== rsp_v.rdata[63:32]) begin
        fail($sformatf("read of %h: halves differ %h", t.addr, rsp_v.rdata));
      end
      ok = 0;
      foreach (t.allowed[k]) if (t.allowed[k] === rsp_v.rdata[31:0]) ok = 1;
      if (!ok) begin
        fail($sformatf(
             "read of %h granted in cycle %0d: data %h, expected %h%s",
             t.addr,
             t.gnt_cycle,
             rsp_v.rdata[31:0],
             t.allowed[0],
             t.allowed.size() > 1 ? " (or a later store's value)" : ""
             ));
      end
    end
    void'(done_mbx.try_put(t));
  endfunction

  function automatic void drive();
    ib_dc_rd_txn nx;
    if (!vif.rst_n) begin
      reset();
      return;
    end
    // Terms of the read answered next
    vif.rd_live   = 1'b1;
    vif.rd_deny   = 1'b0;
    vif.rd_oldest = 1'b1;
    if (outst.size() != 0) begin
      nx = outst[0];
      if (nx.kill && vif.cycle >= nx.kill_cycle) nx.killed = 1'b1;
      vif.rd_live   = !nx.killed;
      vif.rd_deny   = nx.deny;
      vif.rd_oldest = !nx.killed && vif.cycle >= nx.oldest_cycle;
    end
    // A request not granted may be withdrawn or replaced (the LSU's EX moved on)
    if (cur != null && !cur.forced && $urandom_range(3) == 0) cur = null;
    if (cur == null && (cfg.rd_en || force_addr.size() != 0)
        && (force_addr.size() != 0 || $urandom_range(
            99
        ) < cfg.rd_pct)) begin
      cur = new_read();
    end
    // A random request may be held in this cycle: speculative valid without the valid.
    vif.rd_spec  = cur != null;
    vif.rd_valid = cur != null && (cur.forced || $urandom_range(3) != 0);
    if (cur != null) begin
      vif.rd_req.addr  = cur.addr;
      vif.rd_req.we    = 1'b0;
      vif.rd_req.be    = '1;
      vif.rd_req.wdata = 'x;
      vif.rd_req.lock  = cur.lock;
      vif.rd_req.user  = 1'b0;
    end
  endfunction
endclass : ib_dc_rd_agent
