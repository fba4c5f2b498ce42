// ib_test_dc_ecc: SECDED single- and double-bit errors and tag parity errors flipped in the
// D-cache RAM models (ib_dc_bd_if, paths from the D-cache specification) with program dc_ecc
// (cases in its header) under the reference-model scoreboard, which accepts the two expected
// load access faults (ib_dc_checker expect_fault). Checked besides the program's own checks: the
// single-bit error is scrubbed (the RAM word holds the correct code word again); the error events
// of the D-cache are one or more per case with its kind and class (a tag parity event matches by
// set, since its address may be rebuilt from the flipped tag): ECC single corrected, ECC double
// uncorrected (clean line), ECC double fatal (dirty line), parity corrected (clean), parity
// fatal (dirty), each at its line; and no data-master event.
class ib_test_dc_ecc extends ib_test_dc_base;

  typedef struct {
    bit [31:0]             line;
    ib_pkg::ib_err_kind_e  kind;
    ib_pkg::ib_err_class_e cls;
    int unsigned           hits;
  } exp_t;

  ib_pkg::ib_err_event_t events[$];

  function new(ib_tb_vifs vifs);
    super.new("dc_ecc", vifs);
    max_cycles = 200_000;
  endfunction

  task watch_events();
    forever begin
      @(posedge vifs.dc.clk);
      if (vifs.dc.rst_n !== 1'b1) continue;
      if (vifs.dc.dc_err_valid === 1'b1) begin
        events.push_back(vifs.dc.dc_err);
        note($sformatf(
             "error event: %s %s %s at %h",
             vifs.dc.dc_err.src.name(),
             vifs.dc.dc_err.kind.name(),
             vifs.dc.dc_err.cls.name(),
             vifs.dc.dc_err.addr
             ));
      end
      if (vifs.dc.axi_err_valid === 1'b1) begin
        events.push_back(vifs.dc.axi_err);
        note($sformatf(
             "error event: %s %s %s at %h",
             vifs.dc.axi_err.src.name(),
             vifs.dc.axi_err.kind.name(),
             vifs.dc.axi_err.cls.name(),
             vifs.dc.axi_err.addr
             ));
      end
    end
  endtask

  // Way of the line at addr, or -1 with a failure.
  function int way_of(bit [31:0] addr);
    int w = vifs.dc_bd.find_way(addr);
    if (w < 0) begin
      string t = "";
      for (int unsigned k = 0; k < env.cfg.DcacheWays; k++) begin
        t = {t, $sformatf(" %h", vifs.dc_bd.read_tag(k, vifs.dc_bd.set_of(addr)))};
      end
      fail($sformatf(
           "line %h (set %0d) not found in the tag RAMs (%0d): entries%s",
           addr,
           vifs.dc_bd.set_of(
               addr
           ),
           w,
           t
           ));
    end
    return w;
  endfunction

  function void flip_data(bit [31:0] addr, bit [38:0] mask);
    int          w = way_of(addr);
    int unsigned idx = vifs.dc_bd.data_idx(addr);
    int unsigned h = vifs.dc_bd.half_of(addr);
    if (w < 0) return;
    vifs.dc_bd.write_data(w, h, idx, vifs.dc_bd.read_data(w, h, idx) ^ mask);
  endfunction

  function void flip_tag(bit [31:0] addr, int unsigned bitn);
    int          w = way_of(addr);
    int unsigned set = vifs.dc_bd.set_of(addr);
    if (w < 0) return;
    vifs.dc_bd.write_tag(w, set, vifs.dc_bd.read_tag(w, set) ^ (32'h1 << bitn));
  endfunction

  // The refills of the line the program just read are written: the data master is idle.
  task settle();
    int unsigned n = 0;
    while (env.axi_d.drv.outstanding() != 0 && n < 2000) begin
      clks(1);
      n++;
    end
    clks(20);
  endtask

  task body();
    bit   [31:0] ec = DcBase + 32'h3000;
    bit          ok;
    int          w1;
    bit   [38:0] good;
    exp_t        exp                                                                 [$];
    exp_t        e;
    bit   [31:0] set_mask = (env.cfg.DcacheBytes / env.cfg.DcacheWays - 1) & ~32'h1f;
    e.hits = 0;
    e.line = ec;
    e.kind = ib_pkg::EKIND_ECC_SINGLE;
    e.cls  = ib_pkg::ECLS_CORRECTED;
    exp.push_back(e);
    e.line = ec + 32'h40;
    e.kind = ib_pkg::EKIND_ECC_DOUBLE;
    e.cls  = ib_pkg::ECLS_UNCORRECTED;
    exp.push_back(e);
    e.line = ec + 32'h80;
    e.cls  = ib_pkg::ECLS_FATAL;
    exp.push_back(e);
    e.line = ec + 32'hc0;
    e.kind = ib_pkg::EKIND_PARITY;
    e.cls  = ib_pkg::ECLS_CORRECTED;
    exp.push_back(e);
    e.line = ec + 32'h100;
    e.cls  = ib_pkg::ECLS_FATAL;
    exp.push_back(e);
    reset_dut();
    void'(start_program("dc_ecc", 32'h4000));
    if (errors.size() != 0) return;
    fork
      watch_events();
    join_none
    // 1: one data bit of word 0 of L1
    wait_sync(1, ok);
    if (!ok) return;
    settle();
    w1 = way_of(ec);
    if (w1 < 0) return;
    good = vifs.dc_bd.read_data(w1, 0, vifs.dc_bd.data_idx(ec));
    flip_data(ec, 39'h1 << 5);
    ack(1);
    // 3: two data bits of word 0 of the dirty L3
    wait_sync(3, ok);
    if (!ok) return;
    settle();
    check(vifs.dc_bd.read_data(w1, 0, vifs.dc_bd.data_idx(ec)) == good,
          "1: the corrected word was not scrubbed");
    flip_data(ec + 32'h80, (39'h1 << 1) | (39'h1 << 34));
    env.dc_chk.expect_fault(ec + 32'h80);
    ack(3);
    // 4: a tag bit of L4
    wait_sync(4, ok);
    if (!ok) return;
    settle();
    flip_tag(ec + 32'hc0, 2);
    ack(4);
    // 5: a tag bit of the dirty L5: its data is lost, the model takes memory's copy
    wait_sync(5, ok);
    if (!ok) return;
    settle();
    flip_tag(ec + 32'h100, 0);
    for (int k = 0; k < 8; k++)
      write_behind(ec + 32'h100 + 4 * k, env.ext_mem.read32(ec + 32'h100 + 4 * k));
    ack(5);
    // 2: two data bits of word 0 of L2
    wait_sync(2, ok);
    if (!ok) return;
    settle();
    flip_data(ec + 32'h40, (39'h1 << 3) | (39'h1 << 20));
    env.dc_chk.expect_fault(ec + 32'h40);
    ack(2);
    finish_program();
    clks(50);
    if (!vifs.dc.connected) begin
      fail("the D-cache error-event ports are not connected (IB_TB_DC_EVENTS)");
      return;
    end
    foreach (events[i]) begin
      ib_pkg::ib_err_event_t ev = events[i];
      int                    k = -1;
      // A tag parity event may carry the address rebuilt from the flipped tag: same set.
      foreach (exp[j]) begin
        if (k < 0 && (exp[j].line == (ev.addr & ~32'h1f) ||
                      (ev.kind == ib_pkg::EKIND_PARITY && exp[j].kind == ib_pkg::EKIND_PARITY &&
                       ((exp[j].line ^ ev.addr) & set_mask) == 0)))
          k = j;
      end
      if (k < 0 || ev.src != ib_pkg::ESRC_DCACHE || ev.kind != exp[k].kind ||
          ev.cls != exp[k].cls) begin
        fail($sformatf(
             "unexpected error event: source %s kind %s class %s address %h",
             ev.src.name(),
             ev.kind.name(),
             ev.cls.name(),
             ev.addr
             ));
        return;
      end
      exp[k].hits++;
    end
    foreach (exp[j]) begin
      if (exp[j].hits == 0) begin
        fail($sformatf(
             "%0d error events for line %h (%s, %s), one or more expected",
             exp[j].hits,
             exp[j].line,
             exp[j].kind.name(),
             exp[j].cls.name()
             ));
        return;
      end
    end
    note($sformatf("%0d error events as injected", events.size()));
  endtask

endclass : ib_test_dc_ecc
