// ib_dc_test: the phases of the D-cache unit bench.
//   1. directed smoke: miss, hit (answer the cycle after the grant), store and read back, AMO,
//      LR/SC, CBO clean/flush/inval, FENCE.I clean, device write and read, a read and a store
//      with the cache disabled, a flush walk with the bus memory compared to the reference;
//   2. random reads and drains (flushed, denied, not-yet-oldest reads), random slave latency and
//      readiness, with a random sequenced operation, device access, walk or dc_en change
//      between traffic bursts (read port and drain idle, as the LSU issues them);
//   3. as 2 with bus errors and late answers (data master timeout) on read-only lines and
//      device reads, SLVERR/DECERR on B, and forced timeouts;
//   4. as 2 with single-bit injections into the data RAM writes (fills, stores, AMOs, scrubs);
//   5. resets in the middle of traffic (the slave drops its transactions; the reference takes
//      the bus memory, since reset empties the cache);
//   6. a final flush walk and the whole bus memory compared to the reference.
class ib_dc_test;
  virtual ib_dc_lsu_if vif;
  virtual ib_axi_if    avif;
  ib_dc_cfg            cfg;
  ib_dc_ref            refm;
  ib_dc_axi_slave      slv;
  ib_dc_axi_checker    axchk;
  ib_dc_rd_agent       rd;
  ib_dc_st_agent       st;
  ib_dc_seq_agent      seq;
  ib_dc_event_checker  ev;
  ib_dc_cov            cov;
  int unsigned         n_resets;
  int unsigned         n_inj;
  longint unsigned     last_wr_gap;  // cycles from the end of a walk to its last bus write
  longint unsigned     max_wr_gap;

  function new(virtual ib_dc_lsu_if vif, virtual ib_axi_if avif);
    this.vif          = vif;
    this.avif         = avif;
    cfg               = new();
    refm              = new();
    slv               = new(avif, cfg);
    axchk             = new(avif);
    axchk.slv         = slv;
    rd                = new(vif, cfg, refm, slv);
    st                = new(vif, cfg, refm);
    seq               = new(vif, cfg, refm, slv);
    ev                = new(vif, slv);
    cov               = new(vif, avif, rd.done_mbx, slv.done_mbx);
    vif.ctl           = '0;
    vif.ctl.dc_en     = 1'b1;
    vif.ctl.ic_en     = 1'b1;
    vif.timeout_limit = '0;
    vif.timeout_force = 1'b0;
    vif.inj           = '0;
    vif.rd_valid      = 1'b0;
    vif.rd_spec       = 1'b0;
    vif.st_valid      = 1'b0;
    vif.dcs_valid     = 1'b0;
    vif.dev_valid     = 1'b0;
    vif.rd_live       = 1'b1;
    vif.rd_oldest     = 1'b1;
    vif.rd_deny       = 1'b0;
  endfunction

  function automatic void fail(string what);
    tb_fail(Name, $sformatf("cycle %0d %s", vif.cycle, what));
  endfunction

  // Every class samples at the falling edge and drives after the rising edge, in this order.
  task automatic cycle_loop();
    forever begin
      @(negedge vif.clk);
      axchk.sample();
      slv.sample();
      if (vif.rst_n && vif.rd_valid && vif.rd_gnt && vif.st_valid && vif.st_gnt) begin
        fail("read and drain granted in one cycle");
      end
      rd.sample();
      st.sample();
      seq.sample();
      ev.sample();
      cov.sample();
      @(posedge vif.clk);
      #1ps;
      if (!vif.rst_n) slv.reset();
      else slv.drive();
      rd.drive();
      st.drive();
    end
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
    #1ps;
  endtask

  // Reset of the unit (and of the slave); the reference takes the bus memory.
  task automatic reset_dut(int unsigned n);
    @(posedge vif.clk);
    #1ps;
    vif.rst_n = 1'b0;
    seq.reset();
    vif.inj           = '0;
    vif.timeout_force = 1'b0;
    repeat (n) @(posedge vif.clk);
    #2ps;
    refm.load(slv.mem);
    rd.reset();
    st.reset();
    vif.rst_n = 1'b1;
  endtask

  // Read port and drain idle: every read answered, every store granted. Random traffic stays
  // off until the next traffic().
  task automatic quiesce();
    int unsigned n;
    cfg.rd_en = 0;
    cfg.st_en = 0;
    n         = 0;
    while (!(rd.idle() && st.idle())) begin
      if (++n > 50000) fail("read port or drain never idle");
      wait_cycles(1);
    end
  endtask

  // No write on the bus for 32 cycles (every write landed in the bus memory). After a walk
  // (whose write-backs end before dc_busy falls, checked by the sequenced agent) the figure
  // printed, the last bus write counted from the walk's end, is expected to be zero.
  task automatic wait_bus_writes();
    int unsigned     n;
    int unsigned     quiet;
    longint unsigned c0;
    n     = 0;
    quiet = 0;
    c0    = vif.cycle;
    while (quiet < 32) begin
      if (slv.aw_q.size() != 0 || slv.b_q.size() != 0 || avif.awvalid || avif.wvalid) begin
        quiet       = 0;
        last_wr_gap = vif.cycle + 1 - c0;
      end else begin
        quiet++;
      end
      if (++n > 50000) fail("bus writes never end");
      wait_cycles(1);
    end
    if (last_wr_gap > max_wr_gap) max_wr_gap = last_wr_gap;
  endtask

  task automatic traffic(int unsigned n);
    cfg.rd_en = 1;
    cfg.st_en = 1;
    wait_cycles(n);
    quiesce();
  endtask

  task automatic read_one(logic [31:0] a);
    rd.force_addr.push_back(a);
    quiesce();
  endtask

  task automatic directed();
    logic            [31:0] a;
    logic            [31:0] b;
    logic            [31:0] x;
    longint unsigned        c;
    cfg.rd_en = 0;
    cfg.st_en = 0;
    a         = cfg.line_addr(1, cfg.set_pool[1]);
    read_one(a + 4);
    wait_cycles(40);  // the refill ends and the engine writes the line
    read_one(a + 8);
    if (rd.last_cycle != rd.last_gnt + 1) begin
      fail($sformatf(
           "hit of %h answered %0d cycles after its grant, expected 1",
           a + 8,
           rd.last_cycle - rd.last_gnt
           ));
    end
    st.push(a + 12, 4, 32'hcafe_f00d);
    st.push(a + 13, 1, 32'h0000_0055);
    quiesce();
    read_one(a + 12);
    if (rd.last_rsp.rdata[31:0] !== 32'hcafe_55_0d) begin
      fail($sformatf("store read back %h", rd.last_rsp.rdata[31:0]));
    end
    seq.amo(a + 16, AMO_ADD, 32'd5);
    seq.amo(a + 16, AMO_MAXU, 32'hffff_0000);
    read_one(a + 16);
    c = vif.cycle;
    read_one(a + 20);
    seq.sc(a + 20, 32'h1234_5678, c);
    read_one(a + 20);
    seq.cbo(DCS_CBO_CLEAN, a);
    seq.cbo(DCS_CBO_FLUSH, a);
    read_one(a);
    seq.cbo(DCS_CBO_INVAL, a);
    read_one(a);
    // A line cleaned by a clean walk (its write-back waiting for a slow B; stores may drain
    // while a walk of the cache control runs), dirtied again by a store and evicted by a miss
    // of its set: its second write-back must wait for the first one's B (two write-back IDs
    // have no order; the AXI checker fails a write-back of a line whose other write-back is in
    // flight, and the clean walk below compares the bus memory). The other ways hold lines of
    // the set that are read after the store, so the line is the least recently used.
    x = cfg.line_addr(0, cfg.set_pool[0]);
    st.push(x, 4, 32'hc1ea_0001);
    for (int t = 1; t < Ways; t++) read_one(cfg.line_addr(t, cfg.set_pool[0]));
    quiesce();
    cfg.b_lat_min = 100;
    @(posedge vif.clk);
    #1ps;
    vif.ctl.dc_op_valid = 1'b1;
    vif.ctl.dc_op       = COP_DC_CLEAN;
    @(posedge vif.clk);
    #1ps;
    vif.ctl.dc_op_valid = 1'b0;
    vif.ctl.dc_op       = COP_NONE;
    wait_cycles(12);
    st.push(x + 4, 4, 32'hc1ea_0002);
    quiesce();
    for (int t = 1; t < Ways; t++) read_one(cfg.line_addr(t, cfg.set_pool[0]));
    st.push(cfg.line_addr(Ways, cfg.set_pool[0]) + 8, 4, 32'hc1ea_0100);
    quiesce();
    while (vif.dc_busy) wait_cycles(1);
    wait_bus_writes();
    cfg.b_lat_min = 0;
    read_one(x + 4);
    st.push(a + 28, 2, 32'h0000_beef);
    quiesce();
    seq.clean_all();
    seq.dev(1'b1, DevBase + 'h10, 4'hf, 32'h0bad_cafe);
    seq.dev(1'b0, DevBase + 'h10, 4'hf, '0);
    seq.dev(1'b1, DevBase + 'h14, 4'h2, 32'h0000_ab00);
    seq.dev(1'b0, DevBase + 'h14, 4'h3, '0);
    // Cache disabled: clean first (the software rule), then uncached read and store
    seq.walk(COP_DC_CLEAN);
    wait_bus_writes();
    seq.check_all("clean walk");
    vif.ctl.dc_en = 1'b0;
    cfg.dc_en     = 0;
    b             = cfg.line_addr(2, cfg.set_pool[2]);
    read_one(b + 4);
    st.push(b + 4, 4, 32'h600d_d00d);
    quiesce();
    read_one(b + 4);
    st.push(a + 28, 2, 32'h0000_1234);
    quiesce();
    read_one(a + 28);
    // A posted uncached store, the cache enabled at once, a store to the line: its refill must
    // not read the line before the uncached store's B.
    b           = cfg.line_addr(3, cfg.set_pool[2]);
    cfg.lat_max = 60;  // a slow B
    st.push(b + 8, 4, 32'h5a5a_0001);
    while (!st.idle()) wait_cycles(1);
    wait_cycles(3);  // the store took the uncached path (AW/W issued, B outstanding)
    vif.ctl.dc_en = 1'b1;
    cfg.dc_en     = 1;
    st.push(b + 12, 4, 32'h5a5a_0002);
    read_one(b + 8);
    cfg.lat_max = 12;
    seq.cbo(DCS_CBO_FLUSH, b);
    read_one(a + 28);
    read_one(b + 4);
    // Every way of the last set dirty, a clean walk (its last step finds a dirty line), the
    // cache disabled at once, uncached reads of those lines: none may pass its write-back.
    for (int w = 0; w < Ways; w++)
      st.push(cfg.line_addr(w, Sets - 1) + 4 * w, 4, 32'h7e57_0000 + w);
    quiesce();
    cfg.lat_max = 60;  // slow write-backs
    seq.walk(COP_DC_CLEAN);
    vif.ctl.dc_en = 1'b0;
    for (int w = Ways - 1; w >= 0; w--) read_one(cfg.line_addr(w, Sets - 1) + 4 * w);
    vif.ctl.dc_en = 1'b1;
    cfg.lat_max   = 12;
    seq.walk(COP_DC_FLUSH);
    wait_bus_writes();
    seq.check_all("flush walk");
    $display("%s: directed smoke done at cycle %0d", Name, vif.cycle);
  endtask

  // One random operation between traffic bursts (read port and drain idle).
  task automatic random_op();
    logic            [31:0] a;
    int unsigned            k;
    longint unsigned        c;
    a = cfg.rw_line() + 4 * $urandom_range(7);
    k = $urandom_range(99);
    if (!cfg.dc_en) begin
      // Cache disabled: no LR/SC/AMO (the LSU faults them) and no CBOs; re-enable sometimes.
      if (k < 30) begin
        vif.ctl.dc_en = 1'b1;
        cfg.dc_en     = 1;
      end else if (k < 60) begin
        seq.dev(1'($urandom_range(1)), DevBase + 4 * $urandom_range('h7f), 4'hf, $urandom());
      end
      return;
    end
    if (k < 20) begin
      seq.amo(a, ib_amo_op_e'($urandom_range(8)), $urandom());
    end else if (k < 35) begin
      c = vif.cycle;
      read_one(a);
      seq.sc(a, $urandom(), c);
    end else if (k < 45) begin
      seq.cbo(DCS_CBO_CLEAN, a);
    end else if (k < 55) begin
      seq.cbo(DCS_CBO_FLUSH, a);
    end else if (k < 62) begin
      seq.cbo(DCS_CBO_CLEAN, a);
      seq.cbo(DCS_CBO_INVAL, a);
    end else if (k < 66) begin
      seq.clean_all();
    end else if (k < 70) begin
      seq.walk($urandom_range(1) != 0 ? COP_DC_CLEAN : COP_DC_FLUSH);
      wait_bus_writes();
      seq.check_all("walk");
    end else if (k < 72) begin
      seq.walk(COP_DC_CLEAN);
      seq.walk(COP_DC_INVAL);
    end else if (k < 82) begin
      seq.dev(1'($urandom_range(1)), DevBase + 4 * $urandom_range('h7f), 4'($urandom_range(1
              ) != 0 ? 4'hf : (4'h1 << $urandom_range(3))), $urandom());
    end else if (k < 85) begin
      // Disabled at once: an uncached read must not pass the last write-back on the bus.
      seq.walk(COP_DC_CLEAN);
      vif.ctl.dc_en = 1'b0;
      cfg.dc_en     = 0;
    end
  endtask

  task automatic random_phase(string what, int unsigned bursts);
    for (int i = 0; i < bursts; i++) begin
      traffic(20 + $urandom_range(300));
      random_op();
    end
    if (!cfg.dc_en) begin
      vif.ctl.dc_en = 1'b1;
      cfg.dc_en     = 1;
    end
    $display("%s: %s done at cycle %0d (reads %0d, stores %0d)", Name, what, vif.cycle, rd.n_rd,
             st.n_st);
  endtask

  task automatic reset_phase(int unsigned n);
    for (int i = 0; i < n; i++) begin
      cfg.rd_en = 1;
      cfg.st_en = 1;
      wait_cycles(50 + $urandom_range(400));
      reset_dut(1 + $urandom_range(3));
      n_resets++;
      traffic(100);
    end
  endtask

  task automatic expect_event(bit axi, ib_err_kind_e kind, ib_err_class_e cls, string what);
    ib_err_event_t e;
    int unsigned   n;
    n = 0;
    while ((axi ? ev.axi_ev.size() : ev.dc_ev.size()) == 0) begin
      if (++n > 200) fail($sformatf("%s: no %s event", what, kind.name()));
      wait_cycles(1);
    end
    e = axi ? ev.axi_ev.pop_front() : ev.dc_ev.pop_front();
    if (e.kind != kind || e.cls != cls) begin
      fail($sformatf(
           "%s: event %s class %s, expected %s class %s",
           what,
           e.kind.name(),
           e.cls.name(),
           kind.name(),
           cls.name()
           ));
    end
    // One event per failed beat may follow: the same kind and class only.
    wait_cycles(20);
    while ((axi ? ev.axi_ev.size() : ev.dc_ev.size()) != 0) begin
      e = axi ? ev.axi_ev.pop_front() : ev.dc_ev.pop_front();
      if (e.kind != kind || e.cls != cls) begin
        fail($sformatf(
             "%s: further event %s class %s, expected %s class %s",
             what,
             e.kind.name(),
             e.cls.name(),
             kind.name(),
             cls.name()
             ));
      end
    end
  endtask

  // Directed bus errors: SLVERR on every beat of a read-only line's refill (answer err, event,
  // line not allocated: the next read refetches); a forced timeout of a refill; an error answer
  // of a device read; SLVERR on the B of an uncached store (imprecise, fatal).
  task automatic directed_errors();
    logic        [31:0] a;
    int unsigned        n_ar;
    quiesce();
    ev.axi_ev.delete();
    a = cfg.line_addr(RoTag0, cfg.set_pool[3]) + 8;
    seq.cbo(DCS_CBO_INVAL, a);
    slv.force_rd_err = 1;
    read_one(a);
    if (!rd.last_rsp.err) fail($sformatf("read of %h with SLVERR on its refill: no err", a));
    expect_event(1, EKIND_BUS, ECLS_UNCORRECTED, "SLVERR on a refill");
    wait_cycles(20);
    n_ar = slv.n_rd;
    read_one(a);
    if (rd.last_rsp.err) fail($sformatf("read of %h after a failed refill: err", a));
    if (slv.n_rd != n_ar + 1) fail("the line of a failed refill was allocated");
    // Forced timeout of the next transaction: a refill of another read-only line
    wait_cycles(40);
    vif.timeout_limit = 500;
    a                 = cfg.line_addr(RoTag0 + 1, cfg.set_pool[3]) + 4;
    seq.cbo(DCS_CBO_INVAL, a);
    wait_bus_writes();  // the forced expiry takes the next transaction: the refill
    ev.axi_ok         = 1;
    slv.force_rd_late = 1;
    @(posedge vif.clk);
    #1ps;
    vif.timeout_force = 1'b1;
    @(posedge vif.clk);
    #1ps;
    vif.timeout_force = 1'b0;
    read_one(a);
    if (!rd.last_rsp.err) fail($sformatf("read of %h with a forced timeout: no err", a));
    expect_event(1, EKIND_TIMEOUT, ECLS_UNCORRECTED, "forced timeout of a refill");
    wait_cycles(100);
    ev.axi_ok        = 0;
    // Device read answering an error
    slv.force_rd_err = 1;
    seq.dev(1'b0, DevBase + DevErrOff + 'h20, 4'hf, '0);
    if (!seq.dev_rsp.err) fail("device read with SLVERR: no err");
    expect_event(1, EKIND_BUS, ECLS_UNCORRECTED, "SLVERR on a device read");
    // Uncached store with SLVERR on B
    vif.ctl.dc_en   = 1'b0;
    slv.force_b_err = 1;
    st.push(cfg.line_addr(RoTag0 + 2, cfg.set_pool[0]) + 4, 4, 32'h1);
    quiesce();
    expect_event(1, EKIND_BUS, ECLS_FATAL, "SLVERR on an uncached store's B");
    vif.ctl.dc_en = 1'b1;
    wait_cycles(50);
    vif.timeout_limit = '0;
    if (ev.axi_ev.size() != 0) fail("more data master events than errors");
    $display("%s: directed bus errors done at cycle %0d", Name, vif.cycle);
  endtask

  // Directed injections (read-only lines, clean): a double-bit flip into a fill (word 0 of the
  // line): the read of that word is uncorrectable, the clean line is invalidated and refetched;
  // a parity error forced on a fill's tag: the next lookup invalidates the clean line, which is
  // refetched with the right data.
  task automatic directed_inject();
    logic        [31:0] a;
    int unsigned        n_ar;
    int unsigned        n;
    quiesce();
    ev.dc_ev.delete();
    ev.dc_ok = 1;
    a        = cfg.line_addr(RoTag0, cfg.set_pool[1]);
    seq.cbo(DCS_CBO_INVAL, a);
    @(posedge vif.clk);
    #1ps;
    vif.inj.dc_arm    = 1'b1;
    vif.inj.flip_mask = 39'h3 << $urandom_range(37);
    read_one(a + 12);
    n = 0;
    while (!vif.inj_done) begin
      if (++n > 200) fail("dc_arm: no done pulse after a fill");
      @(negedge vif.clk);
    end
    @(posedge vif.clk);
    #1ps;
    vif.inj.dc_arm = 1'b0;
    rd.uncorr_ok   = 1;
    read_one(a);
    rd.uncorr_ok = 0;
    if (rd.last_rsp.uncorr == 2'b00 && !rd.last_rsp.err) begin
      fail($sformatf("read of %h after a double-bit injection: no error (%h)", a, rd.last_rsp.rdata
           ));
    end
    expect_event(0, EKIND_ECC_DOUBLE, ECLS_UNCORRECTED, "double-bit error in a clean line");
    n_ar = slv.n_rd;
    read_one(a);
    if (slv.n_rd != n_ar + 1) fail("a clean line with a double-bit error was not invalidated");
    // Tag parity
    wait_cycles(20);
    a = cfg.line_addr(RoTag0 + 1, cfg.set_pool[1]);
    seq.cbo(DCS_CBO_INVAL, a);
    @(posedge vif.clk);
    #1ps;
    vif.inj.dc_tag_arm = 1'b1;
    read_one(a + 4);
    n = 0;
    while (!vif.inj_tag_done) begin
      if (++n > 200) fail("dc_tag_arm: no done pulse after a fill");
      @(negedge vif.clk);
    end
    @(posedge vif.clk);
    #1ps;
    vif.inj.dc_tag_arm = 1'b0;
    wait_cycles(10);
    n_ar = slv.n_rd;
    read_one(a + 8);
    expect_event(0, EKIND_PARITY, ECLS_CORRECTED, "tag parity error in a clean line");
    if (slv.n_rd != n_ar + 1) fail("a clean line with a tag parity error was not refetched");
    if (ev.dc_ev.size() != 0) fail("more D-cache events than injections");
    ev.dc_ok = 0;
    n_inj += 2;
    $display("%s: directed injections done at cycle %0d", Name, vif.cycle);
  endtask

  // Random single-bit injections under traffic: every write kind may take the flip; the data
  // stays right (corrected on read, scrubbed, or corrected by the copy of a write-back).
  task automatic inject_phase(int unsigned n);
    ev.dc_ok  = 1;
    rd.ecc_ok = 1;
    for (int i = 0; i < n; i++) begin
      int unsigned k;
      cfg.rd_en = 1;
      cfg.st_en = 1;
      wait_cycles($urandom_range(200));
      vif.inj.dc_arm    = 1'b1;
      vif.inj.flip_mask = 39'h1 << $urandom_range(38);
      k                 = 0;
      while (!vif.inj_done) begin
        if (++k > 20000) fail("dc_arm: no done pulse under traffic");
        @(negedge vif.clk);
      end
      @(posedge vif.clk);
      #1ps;
      vif.inj.dc_arm = 1'b0;
      n_inj++;
      traffic($urandom_range(300));
      random_op();
    end
    if (!cfg.dc_en) begin
      vif.ctl.dc_en = 1'b1;
      cfg.dc_en     = 1;
    end
    $display("%s: injections under traffic done at cycle %0d (%0d flips, %0d corrected answers)",
             Name, vif.cycle, n, rd.n_corr);
  endtask

  task automatic run();
    trace_on = $value$plusargs("dc_trace_line=%h", trace_line);
    reset_dut(5);
    directed();
    cfg.lat_max = 12;
    random_phase("random traffic", 60);
    cfg.lat_max   = 40;
    cfg.ready_pct = 40;
    random_phase("random traffic, slow slave", 20);
    cfg.lat_max   = 12;
    cfg.ready_pct = 70;
    directed_errors();
    cfg.rd_err_pct    = 15;
    cfg.rd_tmo_pct    = 5;
    cfg.b_err_pct     = 5;
    cfg.timeout_limit = 200;
    vif.timeout_limit = 200;
    random_phase("random traffic with bus errors", 30);
    quiesce();
    wait_cycles(300);
    cfg.rd_err_pct = 0;
    cfg.rd_tmo_pct = 0;
    cfg.b_err_pct  = 0;
    directed_inject();
    inject_phase(30);
    reset_phase(6);
    // Final: flush everything and compare the whole bus memory
    quiesce();
    seq.walk(COP_DC_FLUSH);
    wait_bus_writes();
    seq.check_all("final flush walk");
    cov.report(1'b1);
    $display("%s: reads %0d (killed %0d, err %0d), stores %0d, evictions %0d, walks %0d", Name,
             rd.n_rd, rd.n_killed, rd.n_err, st.n_st, seq.n_evict, seq.n_walk);
    $display("%s: AMO %0d SC %0d (failed %0d) clean %0d flush %0d inval %0d fence.i %0d dev %0d",
             Name, seq.n_op[DCS_AMO], seq.n_op[DCS_SC], seq.n_sc_fail, seq.n_op[DCS_CBO_CLEAN],
             seq.n_op[DCS_CBO_FLUSH], seq.n_op[DCS_CBO_INVAL], seq.n_op[DCS_CLEAN_ALL], seq.n_dev);
    $display("%s: sequenced answers again %0d", Name, seq.n_again);
    $display("%s: bus writes up to %0d cycles after dc_busy fell", Name, max_wr_gap);
    $display(
        "%s: events per port: D-cache %0d %0d %0d, data master %0d %0d %0d %0d; cycles with several %0d",
        Name, ev.n_dc_port[0], ev.n_dc_port[1], ev.n_dc_port[2], ev.n_axi_port[0],
        ev.n_axi_port[1], ev.n_axi_port[2], ev.n_axi_port[3], ev.n_multi);
    $display("%s: AXI reads %0d writes %0d, error responses %0d; resets %0d, cycles %0d", Name,
             slv.n_rd, slv.n_wr, slv.n_err, n_resets, vif.cycle);
    tb_pass(Name);
  endtask
endclass : ib_dc_test
