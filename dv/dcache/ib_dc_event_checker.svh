// ib_dc_event_checker: the error-event ports of the D-cache (ESRC_DCACHE, one per detector: the
// lookup, the two halves of the write-back copy row) and of the data master (ESRC_AXI_D, one per
// requester: MSHR 0, MSHR 1, the uncached path, the write-back buffer). An event must name its
// source and come on its detector's port (a copy event names its half, the write-back buffer's
// and a posted store's bus errors are fatal, an unused MSHR port stays quiet); a D-cache event is
// allowed only while the test has an injection armed or its effect pending (dc_ok), a
// data-master event only after the slave answered an error or late, or a timeout was forced.
// Events are counted by kind and port; those of one cycle are queued in port order for the
// directed tests.
class ib_dc_event_checker;
  localparam int unsigned PortUc = IbErrAxiDDets - 2;
  localparam int unsigned PortWb = IbErrAxiDDets - 1;

  virtual ib_dc_lsu_if vif;
  ib_dc_axi_slave      slv;
  bit                  dc_ok;
  bit                  axi_ok;  // a timeout was forced
  int unsigned         n_dc                                                 [            8];
  int unsigned         n_axi                                                [            8];
  int unsigned         n_dc_port                                            [  IbErrDcDets];
  int unsigned         n_axi_port                                           [IbErrAxiDDets];
  int unsigned         n_multi;  // cycles with events on more than one port
  ib_err_event_t       dc_ev                                                [            $];
  ib_err_event_t       axi_ev                                               [            $];

  function new(virtual ib_dc_lsu_if vif, ib_dc_axi_slave slv);
    this.vif = vif;
    this.slv = slv;
  endfunction

  function automatic void fail(string what);
    tb_fail(Name, $sformatf("cycle %0d events: %s", vif.cycle, what));
  endfunction

  function automatic void check_dc(int unsigned p, ib_err_event_t e);
    if (e.src != ESRC_DCACHE) fail($sformatf("D-cache port %0d: source %0d", p, e.src));
    if (!dc_ok) begin
      fail($sformatf(
           "D-cache event %s class %s at %h on port %0d with no injection",
           e.kind.name(),
           e.cls.name(),
           e.addr,
           p
           ));
    end
    if (p == 0) begin
      if (!(e.kind inside {EKIND_ECC_SINGLE, EKIND_ECC_DOUBLE, EKIND_PARITY})) begin
        fail($sformatf("lookup event kind %s", e.kind.name()));
      end
    end else begin
      // Write-back copy of one half of a row: its word address, corrected or fatal.
      if (e.requester != EREQ_SCRUB) fail($sformatf("copy event requester %s", e.requester.name()));
      if (e.addr[2] != 1'(p - 1)) fail($sformatf("copy event of half %0d at %h", p - 1, e.addr));
      if (!((e.kind == EKIND_ECC_SINGLE && e.cls == ECLS_CORRECTED) ||
            (e.kind == EKIND_ECC_DOUBLE && e.cls == ECLS_FATAL))) begin
        fail($sformatf("copy event %s class %s", e.kind.name(), e.cls.name()));
      end
    end
  endfunction

  function automatic void check_axi(int unsigned p, ib_err_event_t e);
    if (e.src != ESRC_AXI_D) fail($sformatf("data master port %0d: source %0d", p, e.src));
    if (p >= Mshrs && p < PortUc) fail($sformatf("event on the unused MSHR port %0d", p));
    if (!(axi_ok || slv.n_err != 0)) begin
      fail($sformatf(
           "data master event %s at %h on port %0d with no bus error", e.kind.name(), e.addr, p));
    end
    if (!(e.kind inside {EKIND_BUS, EKIND_TIMEOUT})) begin
      fail($sformatf("data master event kind %s", e.kind.name()));
    end
    // A write-back's B error loses the line: imprecise, fatal, as a posted store's.
    if (p == PortWb && (e.cls != ECLS_FATAL || e.requester != EREQ_DRAIN)) begin
      fail($sformatf("write-back event class %s requester %s", e.cls.name(), e.requester.name()));
    end
  endfunction

  function automatic void sample ();
    int unsigned n;
    if (!vif.rst_n) return;
    n = 0;
    for (int unsigned p = 0; p < IbErrDcDets; p++) begin
      if (vif.err_valid[p]) begin
        check_dc(p, vif.err[p]);
        n_dc[vif.err[p].kind]++;
        n_dc_port[p]++;
        dc_ev.push_back(vif.err[p]);
        n++;
      end
    end
    for (int unsigned p = 0; p < IbErrAxiDDets; p++) begin
      if (vif.axi_err_valid[p]) begin
        check_axi(p, vif.axi_err[p]);
        n_axi[vif.axi_err[p].kind]++;
        n_axi_port[p]++;
        axi_ev.push_back(vif.axi_err[p]);
        n++;
      end
    end
    if (n > 1) n_multi++;
  endfunction
endclass : ib_dc_event_checker
