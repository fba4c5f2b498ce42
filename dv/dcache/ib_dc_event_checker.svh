// ib_dc_event_checker: the error-event ports of the D-cache (ESRC_DCACHE) and of the data master
// (ESRC_AXI_D). An event must name its source; a D-cache event is allowed only while the test
// has an injection armed or its effect pending (dc_ok), a data-master event only after the
// slave answered an error or late, or a timeout was forced. Events are counted by kind and the
// last ones kept for the directed tests.
class ib_dc_event_checker;
  virtual ib_dc_lsu_if vif;
  ib_dc_axi_slave      slv;
  bit                  dc_ok;
  bit                  axi_ok;  // a timeout was forced
  int unsigned         n_dc                            [8];
  int unsigned         n_axi                           [8];
  ib_err_event_t       dc_ev                           [$];
  ib_err_event_t       axi_ev                          [$];

  function new(virtual ib_dc_lsu_if vif, ib_dc_axi_slave slv);
    this.vif = vif;
    this.slv = slv;
  endfunction

  function automatic void fail(string what);
    tb_fail(Name, $sformatf("cycle %0d events: %s", vif.cycle, what));
  endfunction

  function automatic void sample ();
    if (!vif.rst_n) return;
    if (vif.err_valid) begin
      if (vif.err.src != ESRC_DCACHE) fail($sformatf("D-cache event source %0d", vif.err.src));
      if (!dc_ok) begin
        fail($sformatf(
             "D-cache event %s class %s at %h with no injection",
             vif.err.kind.name(),
             vif.err.cls.name(),
             vif.err.addr
             ));
      end
      n_dc[vif.err.kind]++;
      dc_ev.push_back(vif.err);
    end
    if (vif.axi_err_valid) begin
      if (vif.axi_err.src != ESRC_AXI_D) fail($sformatf("AXI event source %0d", vif.axi_err.src));
      if (!(axi_ok || slv.n_err != 0)) begin
        fail($sformatf(
             "data master event %s at %h with no bus error",
             vif.axi_err.kind.name(),
             vif.axi_err.addr
             ));
      end
      if (!(vif.axi_err.kind inside {EKIND_BUS, EKIND_TIMEOUT})) begin
        fail($sformatf("data master event kind %s", vif.axi_err.kind.name()));
      end
      n_axi[vif.axi_err.kind]++;
      axi_ev.push_back(vif.axi_err);
    end
  endfunction
endclass : ib_dc_event_checker
