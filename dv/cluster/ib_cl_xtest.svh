// ib_cl_xtest: the cluster bench's test with the extended checks: the base test ib_cl_test (both
// cores' reference models, the coherence checker, the program's own checks) plus the cluster
// page model (ib_cl_page_chk: register reads, timer and software interrupt inputs, takes and
// their latency, the event counters against the bench's counts of ib_cl_axi_cnt), the memory
// attribute checks of ib_cl_axi_cnt, the external pin pulses of ib_cl_pin_stim and the debug
// sequences of ib_cl_dbg_seq, ib_cl_dbg_abs and ib_cl_dbg_absmod, each as the program asks for
// it through its symbols. With cl_take_exp (symbol value: software takes per core in bits 15:0,
// timer takes per core in bits 31:16), the takes each core made must be those numbers; with
// cl_msip_pingpong the software takes must alternate between the cores, core 1 first. With
// cl_perf_mode the measurement monitor ib_cl_perf_mon times the program's block and compares
// each figure with its target; with cl_buserr_loads the bus error checker ib_cl_err_chk answers
// the program's read-error windows with errors and holds each core's records to its
// access-fault rule.
class ib_cl_xtest extends ib_cl_test;

  ib_cl_axi_cnt    acnt;
  ib_cl_page_chk   page;
  ib_cl_pin_stim   pins;
  ib_cl_dbg_seq    dbg;
  ib_cl_dbg_abs    dabs;
  ib_cl_dbg_absmod dmod;
  ib_cl_perf_mon   perf;
  ib_cl_err_chk    errc;

  function new(virtual ib_cl_if vif, ib_axi_pkg::ib_axi_vif axi_vifs[$],
               ib_axi_pkg::ib_axi_vif l2_vif, virtual ib_apb_if apb_vif,
               virtual ib_cl_mon_if mon_vif);
    super.new(vif, axi_vifs);
    acnt = new(l2_vif, vif);
    page = new(vif, cfg, acnt);
    pins = new(vif);
    dbg  = new(vif, apb_vif);
    dabs = new(vif, apb_vif, mon_vif, l2_vif);
    dmod = new(vif, apb_vif, mon_vif, l2_vif);
    perf = new(mon_vif, l2_vif, vif);
    errc = new(vif, cfg, l2_vif);
    foreach (chk[c]) chk[c].irq_obs = 1'b1;
  endfunction

  virtual task start_hook();
    if (img == null) return;
    if (img.has_sym("cl_nc_base") && img.has_sym("cl_nc_size")) begin
      acnt.nc_base = img.sym("cl_nc_base");
      acnt.nc_size = img.sym("cl_nc_size");
    end
    page.ram    = ram;
    page.memchk = img.has_sym("cl_l2op_memchk");
    pins.configure(img);
    dbg.configure(img);
    dabs.configure(img, mem[0]);
    dmod.configure(img, mem[0]);
    perf.configure(img);
    errc.configure(img, mem[0]);
    // The model accepts an access fault at the accessed address; errc decides whether it was due.
    if (errc.active) begin
      for (int c = 0; c < 2; c++) begin
        void'(ib_ref_dpi_pkg::ib_ref_select(c));
        ib_ref_dpi_pkg::ib_ref_set_fault_injection(1);
      end
      void'(ib_ref_dpi_pkg::ib_ref_select(0));
    end
    fork
      dbg.run();
      dabs.run();
      dmod.run();
    join_none
  endtask

  virtual function void cycle_hook();
    ib_pkg::ib_retire_t r[2];
    acnt.sample();
    for (int c = 0; c < 2; c++) begin
      r = (c == 0) ? vif.ret0 : vif.ret1;
      if (vif.rst_n !== 1'b1 || chk[c].done) continue;
      for (int s = 0; s < 2; s++) begin
        if (r[s].kind == ib_pkg::RET_NONE) continue;
        page.record(c, r[s]);
        pins.record(c, r[s]);
        dbg.record(c, r[s]);
        dabs.record(c, r[s]);
        dmod.record(c, r[s]);
        errc.record(c, r[s]);
        perf.record(c, r[s]);
      end
    end
    page.sample();
    perf.sample();
    dabs.sample();
    dmod.sample();
    errc.sample();
    pins.drive();
    if (acnt.failed) fail(acnt.fail_msg);
    if (page.failed) fail(page.fail_msg);
    if (pins.failed) fail(pins.fail_msg);
    if (dbg.failed) fail(dbg.fail_msg);
    if (dabs.failed) fail(dabs.fail_msg);
    if (dmod.failed) fail(dmod.fail_msg);
    if (perf.failed) fail(perf.fail_msg);
    if (errc.failed) fail(errc.fail_msg);
  endfunction

  virtual function bit fault_allowed();
    return errc.fault_allowed();
  endfunction

  virtual function void report_hook();
    page.report();
    pins.report();
    dbg.report();
    dabs.report();
    dmod.report();
    perf.report();
    errc.report(chk[0].result[0], chk[0].result[1]);
    if (acnt.nc_size != 0) begin
      $display("[cl] NoSnoop transactions: ID 12 %0d, ID 13 %0d", acnt.n_ns_id[0], acnt.n_ns_id[1]);
      check(acnt.n_ns_id[0] != 0 && acnt.n_ns_id[1] != 0,
            "a core made no NoSnoop access of the non-cacheable block");
    end
    if (img.has_sym("cl_take_exp")) begin
      bit [31:0] e = img.sym("cl_take_exp");
      for (int c = 0; c < 2; c++) begin
        check(page.n_take_sw[c] == e[15:0], $sformatf(
              "core %0d: %0d software takes, %0d expected", c, page.n_take_sw[c], e[15:0]));
        check(page.n_take_tmr[c] == e[31:16], $sformatf(
              "core %0d: %0d timer takes, %0d expected", c, page.n_take_tmr[c], e[31:16]));
      end
    end
    if (img.has_sym("cl_msip_pingpong")) begin
      foreach (page.take_order[i]) begin
        if (page.take_order[i] != ((i % 2 == 0) ? 1 : 0)) begin
          fail($sformatf(
               "software take %0d by core %0d: the takes do not alternate", i, page.take_order[i]));
          break;
        end
      end
    end
    if (acnt.failed) fail(acnt.fail_msg);
    if (page.failed) fail(page.fail_msg);
    if (pins.failed) fail(pins.fail_msg);
    if (dbg.failed) fail(dbg.fail_msg);
    if (dabs.failed) fail(dabs.fail_msg);
    if (dmod.failed) fail(dmod.fail_msg);
    if (perf.failed) fail(perf.fail_msg);
    if (errc.failed) fail(errc.fail_msg);
  endfunction

endclass : ib_cl_xtest
