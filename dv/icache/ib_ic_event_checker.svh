// ib_ic_event_checker: checker of the error events and of the tag-injection handshake, from the
// I-cache chapter ("Errors", "Error injection"):
// - master events, one port per detector: port 0 carries bus errors only, port 1 + i timeouts of
//   ID i only; each event matches a bus error or a timeout the AXI slave model injected (kind,
//   ARADDR, first error RRESP, the ID of a timeout), fields EKIND_BUS/ECLS_UNCORRECTED or
//   EKIND_TIMEOUT/ECLS_FATAL, ESRC_AXI_I, EREQ_CORE_A; at the end every injected error was
//   reported (no event can be lost: each detector has its own port);
// - inject_done_o is a one-cycle pulse while the arm is high, once per arming;
// - I-cache events, one port per way: port w reports way w (syndrome[2:0]), ports of ways the
//   configuration does not have stay idle; a tag parity error only after an injection was
//   applied (one event at most per injection), never a data parity error (the bench flips no
//   data bit), fields EKIND_PARITY, ECLS_CORRECTED, ESRC_ICACHE, EREQ_CORE_A, syndrome[6:5]
//   zero.
class ib_ic_event_checker;

  virtual ib_ic_fetch_if vif;
  mailbox #(ib_ic_ev_exp) ev_mb;
  ib_ic_ev_exp owed[$];
  bit done_q;  // inject_done_o in the previous cycle
  bit used;  // the arm was used (done seen) and has not fallen since
  int unsigned inj_unseen;  // injections applied and not yet reported by a lookup
  // Statistics
  int unsigned n_bus;
  int unsigned n_timeout;
  int unsigned n_parity;
  int unsigned n_done;

  function new(virtual ib_ic_fetch_if vif, mailbox#(ib_ic_ev_exp) ev_mb);
    this.vif   = vif;
    this.ev_mb = ev_mb;
  endfunction

  function void fail(string msg);
    ib_common_tb_pkg::tb_fail("icache", $sformatf("cycle %0d: events: %s", vif.cycle, msg));
  endfunction

  function void reset();
    owed.delete();
    done_q     = 1'b0;
    used       = 1'b0;
    inj_unseen = 0;
  endfunction

  // Event on master port p (0: bus error, 1 + i: timeout of ID i).
  function void master_event(int unsigned p);
    ib_pkg::ib_err_event_t ev;
    int                    found;
    ev    = vif.m_err[p];
    found = -1;
    if (ev.src != ib_pkg::ESRC_AXI_I || ev.requester != ib_pkg::EREQ_CORE_A)
      fail($sformatf("master port %0d event src %0d requester %0d", p, ev.src, ev.requester));
    if (ev.kind == ib_pkg::EKIND_BUS) begin
      if (p != 0) fail($sformatf("bus error event on master port %0d", p));
      if (ev.cls != ib_pkg::ECLS_UNCORRECTED) fail("bus error event not uncorrected");
      n_bus++;
    end else if (ev.kind == ib_pkg::EKIND_TIMEOUT) begin
      if (p == 0) fail("timeout event on the bus error port");
      if (ev.cls != ib_pkg::ECLS_FATAL) fail("timeout event not fatal");
      if (ev.syndrome[1:0] != 2'b00) fail("timeout event syndrome[1:0] not zero");
      n_timeout++;
    end else begin
      fail($sformatf("master port %0d event kind %0d", p, ev.kind));
    end
    if (ev.syndrome[6:2] != 5'd0) fail("master event syndrome[6:2] not zero");
    foreach (owed[i]) begin
      if (found < 0 && owed[i].kind == ev.kind && owed[i].addr == ev.addr &&
          (owed[i].kind == ib_pkg::EKIND_TIMEOUT ? (owed[i].id + 1 == p) :
                                                   (owed[i].resp == ev.syndrome[1:0])))
        found = i;
    end
    if (found < 0)
      fail($sformatf(
           "master port %0d event kind %0d addr %h syndrome %b matches no injected error",
           p,
           ev.kind,
           ev.addr,
           ev.syndrome
           ));
    owed.delete(found);
  endfunction

  // Event on I-cache port w (way w).
  function void icache_event(int unsigned w);
    ib_pkg::ib_err_event_t ev;
    ev = vif.err[w];
    if (w >= ib_pkg::IbCfgDefault.IcacheWays)
      fail($sformatf("event on I-cache port %0d: the configuration has no such way", w));
    if (ev.src != ib_pkg::ESRC_ICACHE || ev.kind != ib_pkg::EKIND_PARITY ||
        ev.cls != ib_pkg::ECLS_CORRECTED || ev.requester != ib_pkg::EREQ_CORE_A)
      fail($sformatf("I-cache event src %0d kind %0d cls %0d", ev.src, ev.kind, ev.cls));
    if (ev.syndrome[2:0] != 3'(w))
      fail($sformatf("I-cache port %0d event names way %0d", w, ev.syndrome[2:0]));
    if (ev.syndrome[4])
      fail($sformatf("data parity event at %h: no data bit was flipped", ev.addr));
    if (!ev.syndrome[3]) fail("parity event with neither tag nor data bit");
    if (ev.syndrome[6:5] != 2'b00) fail("parity event syndrome[6:5] not zero");
    if (inj_unseen == 0)
      fail($sformatf("tag parity event at %h (way %0d) without an applied injection", ev.addr, w));
    inj_unseen--;
    n_parity++;
  endfunction

  function void sample ();
    ib_ic_ev_exp e;
    while (ev_mb.try_get(e)) owed.push_back(e);
    if (!vif.rst_n) begin
      reset();
      return;
    end
    for (int unsigned p = 0; p < ib_pkg::IbErrAxiIDets; p++) begin
      if (vif.m_err_valid[p]) master_event(p);
    end
    // Injection handshake
    if (vif.inject_done) begin
      if (done_q) fail("inject_done_o high two cycles");
      if (!vif.inject_arm) fail("inject_done_o without the arm");
      if (used) fail("second inject_done_o for one arming");
      used = 1'b1;
      inj_unseen++;
      n_done++;
    end
    if (!vif.inject_arm) used = 1'b0;
    done_q = vif.inject_done;
    // I-cache events
    for (int unsigned w = 0; w < ib_pkg::IbErrIcDets; w++) begin
      if (vif.err_valid[w]) icache_event(w);
    end
  endfunction

  // End of test: the master owes no event.
  function void final_check();
    if (owed.size() != 0)
      fail($sformatf(
           "%0d injected errors never reported (first: kind %0d addr %h, cycle %0d)",
           owed.size(),
           owed[0].kind,
           owed[0].addr,
           owed[0].cycle
           ));
  endfunction

endclass : ib_ic_event_checker
