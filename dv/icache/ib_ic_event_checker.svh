// ib_ic_event_checker: checker of the error events and of the tag-injection handshake, from the
// I-cache chapter ("Errors", "Error injection"):
// - master events: each matches a bus error or a timeout the AXI slave model injected (kind,
//   ARADDR, first error RRESP), fields EKIND_BUS/ECLS_UNCORRECTED or EKIND_TIMEOUT/ECLS_FATAL,
//   ESRC_AXI_I, EREQ_CORE_A; at the end every injected error was reported (or lost with
//   err_lost_o);
// - inject_done_o is a one-cycle pulse while the arm is high, once per arming;
// - I-cache events: a tag parity error only after an injection was applied (one event at most
//   per injection), never a data parity error (the bench flips no data bit), fields
//   EKIND_PARITY, ECLS_CORRECTED, ESRC_ICACHE, EREQ_CORE_A, syndrome[6:5] zero; err_lost_o
//   never set.
class ib_ic_event_checker;

  virtual ib_ic_fetch_if vif;
  mailbox #(ib_ic_ev_exp) ev_mb;
  ib_ic_ev_exp owed[$];
  int unsigned lost;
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
    lost       = 0;
    done_q     = 1'b0;
    used       = 1'b0;
    inj_unseen = 0;
  endfunction

  function void master_event();
    int found;
    found = -1;
    if (vif.m_err.src != ib_pkg::ESRC_AXI_I || vif.m_err.requester != ib_pkg::EREQ_CORE_A)
      fail($sformatf("master event src %0d requester %0d", vif.m_err.src, vif.m_err.requester));
    if (vif.m_err.kind == ib_pkg::EKIND_BUS) begin
      if (vif.m_err.cls != ib_pkg::ECLS_UNCORRECTED) fail("bus error event not uncorrected");
      n_bus++;
    end else if (vif.m_err.kind == ib_pkg::EKIND_TIMEOUT) begin
      if (vif.m_err.cls != ib_pkg::ECLS_FATAL) fail("timeout event not fatal");
      if (vif.m_err.syndrome[1:0] != 2'b00) fail("timeout event syndrome[1:0] not zero");
      n_timeout++;
    end else begin
      fail($sformatf("master event kind %0d", vif.m_err.kind));
    end
    if (vif.m_err.syndrome[6:2] != 5'd0) fail("master event syndrome[6:2] not zero");
    foreach (owed[i]) begin
      if (found < 0 && owed[i].kind == vif.m_err.kind && owed[i].addr == vif.m_err.addr &&
          (owed[i].kind == ib_pkg::EKIND_TIMEOUT || owed[i].resp == vif.m_err.syndrome[1:0]))
        found = i;
    end
    if (found < 0)
      fail($sformatf(
           "master event kind %0d addr %h syndrome %b matches no injected error",
           vif.m_err.kind,
           vif.m_err.addr,
           vif.m_err.syndrome
           ));
    owed.delete(found);
  endfunction

  function void sample ();
    ib_ic_ev_exp e;
    while (ev_mb.try_get(e)) owed.push_back(e);
    if (!vif.rst_n) begin
      reset();
      return;
    end
    if (vif.m_err_valid) master_event();
    if (vif.m_err_lost) lost++;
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
    // I-cache event
    if (vif.err_lost) fail("I-cache err_lost_o set");
    if (vif.err_valid) begin
      if (vif.err.src != ib_pkg::ESRC_ICACHE || vif.err.kind != ib_pkg::EKIND_PARITY ||
          vif.err.cls != ib_pkg::ECLS_CORRECTED || vif.err.requester != ib_pkg::EREQ_CORE_A)
        fail($sformatf(
             "I-cache event src %0d kind %0d cls %0d", vif.err.src, vif.err.kind, vif.err.cls));
      if (vif.err.syndrome[4])
        fail($sformatf("data parity event at %h: no data bit was flipped", vif.err.addr));
      if (!vif.err.syndrome[3]) fail("parity event with neither tag nor data bit");
      if (vif.err.syndrome[6:5] != 2'b00) fail("parity event syndrome[6:5] not zero");
      if (inj_unseen == 0)
        fail($sformatf(
             "tag parity event at %h (way %0d) without an applied injection",
             vif.err.addr,
             vif.err.syndrome[2:0]
             ));
      inj_unseen--;
      n_parity++;
    end
  endfunction

  // End of test: the master owes no event (an event lost with err_lost_o excused).
  function void final_check();
    if (owed.size() > lost)
      fail($sformatf(
           "%0d injected errors never reported (first: kind %0d addr %h, cycle %0d)",
           owed.size() - lost,
           owed[0].kind,
           owed[0].addr,
           owed[0].cycle
           ));
  endfunction

endclass : ib_ic_event_checker
