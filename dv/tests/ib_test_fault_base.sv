// ib_test_fault_base: frame of the fault-collector tests. reset_fault() starts the
// fault-collector model (ib_fault_model), which checks every page access, the collector's
// outputs and the retire watchdog's events from the reset on, and the NMI watcher (the cycle of
// every NMI trap entry on the retirement port), then resets the design. load_fault_program()
// loads a program whose NMI handler is nmi_entry and places a jump to it at the NMI vector (the
// same word in the reference model's memory). At the end, check_model() requires the model to
// have compared at least one page read.
virtual class ib_test_fault_base extends ib_test_base;

  longint unsigned nmi_cycles[$];  // NMI trap entries (RET_INTR with nmi)
  ib_pkg::ib_err_event_t src_ev[$];  // events of the source watch_src() watches
  longint unsigned src_ev_t[$];  // and their cycles at the collector's port

  function new(string name, ib_tb_vifs vifs);
    super.new(name, vifs);
  endfunction

  // JAL x0 from pc to target.
  static function bit [31:0] jal_x0(bit [31:0] pc, bit [31:0] target);
    bit [31:0] off = target - pc;
    return {off[20], off[10:1], off[11], off[19:12], 5'd0, 7'h6f};
  endfunction

  function ib_mem_image load_fault_program(string prog);
    ib_mem_image img = new();
    string       trace;
    if ($value$plusargs("TRACE=%s", trace)) env.sb.open_trace(trace);
    if (sw_dir == "") begin
      fail("no +SW_DIR given");
      return img;
    end
    if (!img.load_vmem(
            {sw_dir, "/", prog, ".vmem"}
        ) || !img.load_syms(
            {sw_dir, "/", prog, ".sym"}
        )) begin
      fail($sformatf("cannot read %s/%s.vmem or .sym", sw_dir, prog));
      return img;
    end
    if (!img.has_sym("nmi_entry")) begin
      fail($sformatf("%s has no nmi_entry", prog));
      return img;
    end
    img.write32(env.cfg.NmiVector, jal_x0(env.cfg.NmiVector, img.sym("nmi_entry")));
    patch_image(img);
    load_image(img);
    return img;
  endfunction

  // Test data written into the image before it is loaded.
  virtual function void patch_image(ib_mem_image img);
  endfunction

  task reset_fault();
    fork
      env.fault_model.run();
      watch_nmi();
    join_none
    reset_dut();
  endtask

  task watch_nmi();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n === 1'b1 && vifs.probe.retire[0].kind == ib_pkg::RET_INTR &&
          vifs.probe.retire[0].nmi) begin
        nmi_cycles.push_back(vifs.probe.cycle);
      end
    end
  endtask

  // The timeout model m's counts after a run: n_exp expiries, n_exact handshakes in an expiry
  // cycle, every late response ended; the memory model c used every drop rule and set latency.
  function void check_tmo_counts(ib_fault_axi_tmo m, ib_axi_mem_pkg::ib_axi_mem_cfg c,
                                 int unsigned n_exp, int unsigned n_exact);
    check(!m.failed, m.fail_msg);
    check(c.rules_left() == 0, $sformatf("%s: %0d drop rules not hit", m.name, c.rules_left()));
    check(c.lat_base.size() == 0, $sformatf(
          "%s: %0d set latencies not used", m.name, c.lat_base.size()));
    note($sformatf(
         {
           "%s: %0d transactions, %0d expiries, %0d handshakes in an expiry cycle, ",
           "%0d late beats, %0d late ends"
         },
         m.name,
         m.n_starts,
         m.exps.size(),
         m.n_expiry_cycle_hs,
         m.n_late_beats,
         m.n_late_done
         ));
    check(m.exps.size() == n_exp, $sformatf(
          "%s: %0d expiries, %0d expected", m.name, m.exps.size(), n_exp));
    check(
        m.n_expiry_cycle_hs == n_exact, $sformatf(
        "%s: %0d handshakes in an expiry cycle, %0d expected", m.name, m.n_expiry_cycle_hs, n_exact
        ));
    check(m.n_late_done == m.exps.size(), $sformatf(
          "%s: %0d late responses ended, %0d expiries", m.name, m.n_late_done, m.exps.size()));
  endfunction

  // One NMI per expiry of the timeout model m (in order: the programs wait for each NMI before
  // the next timeout); from expiry `first` on (the earlier ones with the NMI masked), each taken
  // more than limit and at most limit + 16 cycles after the transaction's last progress (the
  // requirement's bound, to the NMI trap entry). Returns the worst excess over the limit.
  function int check_tmo_nmi(ib_fault_axi_tmo m, int unsigned limit, int unsigned first = 0);
    int worst = -1;
    check(nmi_cycles.size() == m.exps.size(), $sformatf(
          "%0d NMIs taken, %0d expiries on %s", nmi_cycles.size(), m.exps.size(), m.name));
    foreach (m.exps[i]) begin
      int d;
      if (i >= nmi_cycles.size()) break;
      if (i < first) continue;
      d = int'(nmi_cycles[i] - m.exps[i].p);
      note($sformatf(
           "%s %s %h: timeout to NMI %0d cycles from the last progress (timeout %0d + %0d)",
           m.name,
           m.exps[i].is_write ? "write" : "read",
           m.exps[i].addr,
           d,
           limit,
           d - int'(limit)
           ));
      if (d - int'(limit) > worst) worst = d - int'(limit);
      check(d > int'(limit) && d <= int'(limit + 16), $sformatf(
            "NMI %0d cycles after the last progress of %h, bound %0d", d, m.exps[i].addr, limit + 16
            ));
    end
    note($sformatf("%s: worst timeout to NMI = timeout + %0d cycles (bound + 16)", m.name, worst));
    return worst;
  endfunction

  // The events of source src at the collector's port are exactly the expiries of m: in order,
  // kind timeout, class cls[i], address in the expired transaction's line (or block), in the
  // cycle after the expiry (the master's registered event, fault chapter, timeouts).
  function void check_tmo_events(ib_fault_axi_tmo m, ib_pkg::ib_err_event_t ev[$],
                                 longint unsigned ev_t[$], ib_pkg::ib_err_class_e cls[$],
                                 bit [31:0] addr_mask);
    check(ev.size() == m.exps.size(), $sformatf(
          "%0d %s events at the collector, %0d expiries", ev.size(), m.name, m.exps.size()));
    foreach (ev[i]) begin
      if (i >= m.exps.size() || i >= cls.size()) break;
      check(
          ev[i].kind == ib_pkg::EKIND_TIMEOUT && ev[i].cls == cls[i] &&
                ((ev[i].addr ^ m.exps[i].addr) & addr_mask) == 0 && ev_t[i] == m.exps[i].t + 1,
          $sformatf(
          "event %0d: %s %s at %h in cycle %0d; expiry of %h in cycle %0d, class %s expected",
          i,
          ev[i].kind.name(),
          ev[i].cls.name(),
          ev[i].addr,
          ev_t[i],
          m.exps[i].addr,
          m.exps[i].t,
          cls[i].name()
          ));
    end
  endfunction

  // Events of source src at the collector's port, with their cycle, into src_ev and src_ev_t.
  task watch_src(ib_pkg::ib_err_src_e src);
    forever begin
      @(posedge vifs.fault.clk);
      if (vifs.fault.core_rst_n === 1'b1) begin
        for (int unsigned p = 0; p < ib_fault_pkg::FltPorts; p++) begin
          if (ib_fault_pkg::flt_port_src(p) == src && vifs.fault.ev_valid[p] === 1'b1) begin
            src_ev.push_back(vifs.fault.ev[p]);
            src_ev_t.push_back(vifs.probe.cycle);
          end
        end
      end
    end
  endtask

  function void check_model();
    check(env.fault_model.n_reads > 0, "the fault model compared no page read");
    note($sformatf(
         "fault model: %0d page reads compared, %0d events, %0d records queued",
         env.fault_model.n_reads,
         env.fault_model.n_events,
         env.fault_model.n_logged
         ));
  endfunction

  // AXI memory from base on: word o holds 0x5000_0000 + o, in the memory agent and in the model.
  function void init_axi(bit [31:0] base, int unsigned bytes);
    for (bit [31:0] o = 0; o < bytes; o += 4) begin
      bit [31:0] w = 32'h5000_0000 + o;
      env.ext_mem.write32(base + o, w);
      for (int b = 0; b < 4; b++) ib_ref_dpi_pkg::ib_ref_mem_write8(base + o + b, w[8*b+:8]);
    end
  endfunction

endclass : ib_test_fault_base
