// ib_dcc_test: the phases of the coherent D-cache bench (tb_dcache_coh), in one of four modes
// (+dcc_mode=): excl (the L2 grants every read Exclusive and sends no snoop, as the AXI bridge),
// shared (ReadShared granted Shared, Exclusive or Modified, CleanUnique upgrades; no snoop),
// snoop (as shared, with random snoops and writes of the other core) and mei (snoops with
// Exclusive and Modified grants only, a to-Shared snoop allowed to take the line: the L1
// without a Shared state; not the interface chapter's rule, which snoop checks). Phases:
//   1. directed smoke: miss, hit, store and read back, AMOs, LR/SC, CBO clean/flush/inval,
//      FENCE.I clean, device write and read, a flush walk with the L2 memory compared; in shared
//      and snoop, the requests each access asks, LRs (a miss, a hit of a Shared line) and
//      upgrades answered with errors (once, for every upgrade of a line, with the stores of a
//      ReadShared granted Shared); error answers of fills and device accesses;
//   2. random loads and stores with a random sequenced operation, device access or walk
//      between traffic bursts (read port and drain idle, as the LSU issues them), the L2's
//      latencies and readiness random;
//   3. as 2 with error beats on fills of read-only lines and on uncached device reads;
//   4. resets in the middle of traffic (the L2 side drops its transactions; the reference takes
//      the L2's memory, since reset empties the cache);
//   5. a final flush walk, the L2 memory compared to the reference, nothing left outstanding.
// The core-side agents, the reference memory's read checks and the event checker are those of
// the D-cache bench (ib_dcache_tb_pkg); the L2 agent stands in for their AXI slave.
class ib_dcc_test;
  virtual ib_dc_lsu_if vif;
  virtual ib_dc_coh_if cvif;
  ib_dc_cfg            cfg;
  ib_dcc_cfg           ccfg;
  ib_dcc_ref           refm;
  ib_dcc_l2_agent      l2;
  ib_dc_rd_agent       rd;
  ib_dc_st_agent       st;
  ib_dc_seq_agent      seq;
  ib_dc_event_checker  ev;
  ib_dcc_snp_agent     snp;
  string               mode;
  int unsigned         n_resets;

  function new(virtual ib_dc_lsu_if vif, virtual ib_dc_coh_if cvif, virtual ib_axi_if avif);
    this.vif          = vif;
    this.cvif         = cvif;
    cfg               = new();
    ccfg              = new();
    refm              = new();
    l2                = new(cvif, vif, avif, cfg, ccfg, refm);
    rd                = new(vif, cfg, refm, l2);
    st                = new(vif, cfg, refm);
    seq               = new(vif, cfg, refm, l2);
    l2.seq            = seq;
    ev                = new(vif, l2);
    snp               = new(cvif, vif, cfg, ccfg, refm, l2, seq, rd, st);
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
    if (!$value$plusargs("dcc_mode=%s", mode)) mode = "snoop";
    case (mode)
      "excl":  ccfg.evict_strict = 0;
      "shared": begin
        ccfg.grant_shared = 1;
        ccfg.grant_mod    = 1;
      end
      "snoop": begin
        ccfg.grant_shared = 1;
        ccfg.grant_mod    = 1;
        ccfg.snoop_en     = 1;
      end
      "mei": begin
        ccfg.grant_mod      = 1;
        ccfg.snoop_en       = 1;
        ccfg.shared_drop_ok = 1;
      end
      default: tb_fail(Name, $sformatf("unknown +dcc_mode=%s", mode));
    endcase
  endfunction

  function automatic void fail(string what);
    tb_fail(Name, $sformatf("cycle %0d %s", vif.cycle, what));
  endfunction

  // Every class samples at the falling edge and drives after the rising edge, in this order
  // (the snoop agent after the core side, so that a load granted in the cycle of a snoop's
  // answer may see the other core's write).
  task automatic cycle_loop();
    forever begin
      @(negedge vif.clk);
      l2.sample();
      if (vif.rst_n && vif.rd_valid && vif.rd_gnt && vif.st_valid && vif.st_gnt) begin
        fail("read and drain granted in one cycle");
      end
      rd.sample();
      st.sample();
      seq.sample();
      ev.sample();
      snp.sample();
      @(posedge vif.clk);
      #1ps;
      l2.drive();
      snp.drive();
      rd.drive();
      st.drive();
    end
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
    #1ps;
  endtask

  task automatic reset_dut(int unsigned n);
    @(posedge vif.clk);
    #1ps;
    vif.rst_n = 1'b0;
    seq.reset();
    vif.inj = '0;
    repeat (n) @(posedge vif.clk);
    #2ps;
    refm.load(l2.mem);
    rd.reset();
    st.reset();
    snp.reset();
    vif.rst_n = 1'b1;
  endtask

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

  // Snoops off until every one is answered, and the L2 side idle (for whole-memory checks).
  task automatic settle();
    bit          en;
    int unsigned n;
    en            = ccfg.snoop_en;
    ccfg.snoop_en = 0;
    n             = 0;
    while (!(snp.idle() && l2.idle())) begin
      if (++n > 50000) fail("snoops or L2 transactions never end");
      wait_cycles(1);
    end
    wait_cycles(4);
    ccfg.snoop_en = en;
  endtask

  task automatic traffic(int unsigned n);
    cfg.rd_en = 1;
    cfg.st_en = 1;
    wait_cycles(n);
    quiesce();
  endtask

  task automatic read_one(logic [31:0] a);
    rd.force_addr.push_back(a);
    rd.force_lock.push_back(1'b0);
    quiesce();
  endtask

  // An LR of a (lock set on the read port).
  task automatic read_lr(logic [31:0] a);
    rd.force_addr.push_back(a);
    rd.force_lock.push_back(1'b1);
    quiesce();
  endtask

  function automatic void core_mark(int unsigned op, logic [31:0] a);
    snp.core_op         = op;
    snp.core_line       = line_of(a);
    snp.core_line_valid = op != 0;
  endfunction

  task automatic amo(logic [31:0] a, ib_amo_op_e o, logic [31:0] b);
    core_mark(ib_dcc_snp_agent::CoreAmo, a);
    refm.speculate(a, seq.amo_calc(o, refm.word(a), b));
    seq.amo(a, o, b);
    refm.spec.delete();
    core_mark(0, '0);
  endtask

  task automatic lr_sc(logic [31:0] a, logic [31:0] d);
    longint unsigned c;
    int unsigned     n;
    core_mark(ib_dcc_snp_agent::CoreLrsc, a);
    c = vif.cycle;
    read_one(a);
    refm.speculate(a, d);
    n                = seq.n_op[DCS_SC];
    snp.sc_addr      = {a[31:2], 2'b00};
    snp.sc_data      = d;
    snp.sc_lost      = 0;
    snp.sc_lost_done = 0;
    seq.sc(a, d, c);
    if (seq.n_op[DCS_SC] != n && !seq.last_rsp.sc_fail && snp.sc_lost && !snp.sc_lost_done) begin
      fail($sformatf("SC at %h succeeded though a snoop took its line before the SC wrote", a));
    end
    refm.spec.delete();
    core_mark(0, '0);
  endtask

  task automatic cbo(dcs_op_e o, logic [31:0] a);
    core_mark(ib_dcc_snp_agent::CoreCbo, a);
    l2.inval_valid = o == DCS_CBO_INVAL;
    l2.inval_line  = line_of(a);
    seq.cbo(o, a);
    l2.inval_valid = 0;
    core_mark(0, '0);
  endtask

  // FENCE.I clean and whole-cache walks compare the whole L2 memory when they end: snoops run
  // on (a snoop that takes a line from the write-back buffer completes before the L2 starts the
  // line's WriteBack, so the L2 holds the data when the walk ends).
  task automatic clean_all();
    core_mark(ib_dcc_snp_agent::CoreCbo, '0);
    snp.core_line_valid = 0;
    seq.clean_all();
    core_mark(0, '0);
  endtask

  task automatic walk(ib_cache_op_e o);
    seq.walk(o);
  endtask

  task automatic directed();
    logic [31:0] a;
    cfg.rd_en = 0;
    cfg.st_en = 0;
    a         = cfg.line_addr(1, cfg.set_pool[1]);
    read_one(a + 4);
    wait_cycles(40);
    read_one(a + 8);
    st.push(a + 12, 4, 32'hcafe_f00d);
    st.push(a + 13, 1, 32'h0000_0055);
    quiesce();
    read_one(a + 12);
    if (rd.last_rsp.rdata[31:0] !== 32'hcafe_55_0d) begin
      fail($sformatf("store read back %h", rd.last_rsp.rdata[31:0]));
    end
    amo(a + 16, AMO_ADD, 32'd5);
    amo(a + 16, AMO_MAXU, 32'hffff_0000);
    read_one(a + 16);
    lr_sc(a + 20, 32'h1234_5678);
    read_one(a + 20);
    cbo(DCS_CBO_CLEAN, a);
    cbo(DCS_CBO_FLUSH, a);
    read_one(a);
    cbo(DCS_CBO_INVAL, a);
    read_one(a);
    // A load miss granted Shared (shared and snoop modes) and a store to it: a CleanUnique
    a = cfg.line_addr(2, cfg.set_pool[0]);
    read_one(a);
    st.push(a + 4, 4, 32'h5eed_0001);
    quiesce();
    read_one(a + 4);
    clean_all();
    seq.dev(1'b1, DevBase + 'h10, 4'hf, 32'h0bad_cafe);
    seq.dev(1'b0, DevBase + 'h10, 4'hf, '0);
    walk(COP_DC_FLUSH);
    settle();
    seq.check_all("flush walk");
    $display("%s: directed smoke done at cycle %0d", Name, vif.cycle);
  endtask

  // The next requests of the line at a include op, within 400 cycles.
  task automatic expect_op(logic [31:0] a, ib_coh_pkg::coh_req_op_e op, string what);
    int unsigned n;
    n = 0;
    while (!(l2.last_op.exists(
        line_of(a)
    ) && l2.last_op[line_of(
        a
    )] == op)) begin
      if (++n > 400) begin
        fail($sformatf(
             "%s: no %s of %h (last request %s)",
             what,
             op.name(),
             line_of(
                 a
             ),
             l2.last_op.exists(
                 line_of(a)
             ) ? l2.last_op[line_of(
                 a
             )].name() : "none"
             ));
      end
      wait_cycles(1);
    end
    l2.last_op.delete(line_of(a));
  endtask

  // Directed requests (shared and snoop modes): a load miss asks ReadShared, a store miss
  // ReadUnique, a store to a line granted Shared CleanUnique, a clean victim sends Evict.
  task automatic directed_ops();
    logic [31:0] a;
    bit          en;
    en            = ccfg.snoop_en;  // no snoop changes the states these requests follow from
    ccfg.snoop_en = 0;
    settle();
    a = cfg.line_addr(3, cfg.set_pool[1]);
    cbo(DCS_CBO_INVAL, a);
    l2.force_grant = 1 + ib_coh_pkg::COH_GRANT_EXCLUSIVE;
    read_one(a + 8);
    expect_op(a, ib_coh_pkg::COH_READ_SHARED, "load miss");
    cbo(DCS_CBO_FLUSH, a);
    expect_op(a, ib_coh_pkg::COH_EVICT, "flush of a clean line");
    st.push(a + 4, 4, 32'h57_0001);
    quiesce();
    expect_op(a, ib_coh_pkg::COH_READ_UNIQUE, "store miss");
    cbo(DCS_CBO_FLUSH, a);
    expect_op(a, ib_coh_pkg::COH_WRITE_BACK, "flush of a dirty line");
    l2.force_grant = 1 + ib_coh_pkg::COH_GRANT_SHARED;
    read_one(a + 12);
    st.push(a + 16, 4, 32'h57_0002);
    quiesce();
    expect_op(a, ib_coh_pkg::COH_CLEAN_UNIQUE, "store to a Shared line");
    read_one(a + 16);
    l2.force_grant = 1 + ib_coh_pkg::COH_GRANT_SHARED;
    a              = cfg.line_addr(4, cfg.set_pool[1]);
    cbo(DCS_CBO_INVAL, a);
    read_one(a);
    amo(a + 4, AMO_ADD, 32'd1);
    expect_op(a, ib_coh_pkg::COH_CLEAN_UNIQUE, "AMO to a Shared line");
    ccfg.snoop_en = en;
    $display("%s: directed requests done at cycle %0d", Name, vif.cycle);
  endtask

  // A to-Shared snoop of a line held Exclusive whose answer the L2 does not take yet (the
  // snoop-response channel not ready), then a store to the line (snoop mode): the L1 makes the
  // line Shared at the snoop's lookup and asks CleanUnique for the store before the L2 has the
  // answer; the L2 serves the upgrade after the snoop (the interface chapter, Ordering and
  // deadlock rules 1 and 3), so the request is legal. Then a to-Shared snoop of a Shared line
  // whose CleanUnique the L2 holds (the L2's start latency held long).
  task automatic directed_snoop_upgrade();
    logic        [31:0] a;
    int unsigned        sp;
    int unsigned        n;
    bit                 en;
    en            = ccfg.snoop_en;
    ccfg.snoop_en = 0;
    settle();
    a = cfg.line_addr(5, cfg.set_pool[1]);
    cbo(DCS_CBO_INVAL, a);
    l2.force_grant = 1 + ib_coh_pkg::COH_GRANT_EXCLUSIVE;
    read_one(a);
    settle();
    l2.last_op.delete(line_of(a));
    sp                = ccfg.sr_ready_pct;
    ccfg.sr_ready_pct = 0;
    snp.send(line_of(a), ib_coh_pkg::COH_SNP_TO_SHARED);
    n = 0;
    while (snp.cur != null || !cvif.sr_valid) begin
      if (++n > 100) fail("directed to-Shared snoop not taken and answered");
      wait_cycles(1);
    end
    st.push(a + 4, 4, 32'h5a_0001);
    expect_op(a, ib_coh_pkg::COH_CLEAN_UNIQUE, "store to a line a held snoop made Shared");
    wait_cycles(10);
    ccfg.sr_ready_pct = sp;
    quiesce();
    settle();
    read_one(a + 4);
    if (rd.last_rsp.rdata[31:0] !== 32'h5a_0001) fail("store after a held snoop not read back");
    // The other order: a to-Shared snoop of a Shared line whose CleanUnique the L2 holds (race
    // table: no change; the upgrade then completes)
    l2.force_grant = 1 + ib_coh_pkg::COH_GRANT_SHARED;
    a              = cfg.line_addr(5, cfg.set_pool[2]);
    cbo(DCS_CBO_INVAL, a);
    read_one(a);
    settle();
    ccfg.lat_min = 40;
    st.push(a + 8, 4, 32'h5a_0002);
    expect_op(a, ib_coh_pkg::COH_CLEAN_UNIQUE, "store to a Shared line");
    snp.send(line_of(a), ib_coh_pkg::COH_SNP_TO_SHARED);
    ccfg.lat_min = 0;
    quiesce();
    settle();
    if (snp.hit[0][1][ib_dcc_snp_agent::RaceUpgrade] == 0) begin
      fail("directed to-Shared snoop of a Shared line with its upgrade queued not met");
    end
    read_one(a + 8);
    if (rd.last_rsp.rdata[31:0] !== 32'h5a_0002) fail("store after a snoop of its upgrade lost");
    ccfg.snoop_en = en;
    $display("%s: directed snoop before an upgrade done at cycle %0d", Name, vif.cycle);
  endtask

  task automatic expect_event(ib_err_kind_e kind, ib_err_class_e cls, string what);
    ib_err_event_t e;
    int unsigned   n;
    n = 0;
    while (ev.axi_ev.size() == 0) begin
      if (++n > 400) fail($sformatf("%s: no %s event", what, kind.name()));
      wait_cycles(1);
    end
    e = ev.axi_ev.pop_front();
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
    wait_cycles(20);
    while (ev.axi_ev.size() != 0) begin
      e = ev.axi_ev.pop_front();
      if (e.kind != kind || e.cls != cls) begin
        fail($sformatf("%s: further event %s class %s", what, e.kind.name(), e.cls.name()));
      end
    end
  endtask

  // Directed LRs (shared and snoop modes, no snoops): an LR miss asks ReadUnique and its SC
  // succeeds; an LR that hits a Shared line starts the line's upgrade (CleanUnique) and its SC
  // succeeds on the line made unique (the interface chapter, Line states).
  task automatic directed_lr();
    logic     [31:0] a;
    dcs_rsp_t        rsp;
    bit              en;
    en            = ccfg.snoop_en;
    ccfg.snoop_en = 0;
    settle();
    a = cfg.line_addr(6, cfg.set_pool[1]);
    cbo(DCS_CBO_INVAL, a);
    l2.last_op.delete(line_of(a));
    read_lr(a + 4);
    expect_op(a, ib_coh_pkg::COH_READ_UNIQUE, "LR miss");
    seq.op(DCS_SC, a + 4, AMO_SWAP, 32'h1a_0001, rsp);
    if (rsp.err || rsp.sc_fail)
      fail($sformatf("SC after an LR miss: err %0b sc_fail %0b", rsp.err, rsp.sc_fail));
    refm.write_word(a + 4, 4'hf, 32'h1a_0001);
    read_one(a + 4);
    a = cfg.line_addr(7, cfg.set_pool[1]);
    cbo(DCS_CBO_INVAL, a);
    l2.force_grant = 1 + ib_coh_pkg::COH_GRANT_SHARED;
    read_one(a);
    expect_op(a, ib_coh_pkg::COH_READ_SHARED, "load miss before an LR");
    settle();  // the fill installed: the LR hits the Shared line
    read_lr(a + 8);
    expect_op(a, ib_coh_pkg::COH_CLEAN_UNIQUE, "LR hit of a Shared line");
    settle();
    seq.op(DCS_SC, a + 8, AMO_SWAP, 32'h1a_0002, rsp);
    if (rsp.err || rsp.sc_fail)
      fail($sformatf("SC after an LR of a Shared line: err %0b sc_fail %0b", rsp.err, rsp.sc_fail));
    refm.write_word(a + 8, 4'hf, 32'h1a_0002);
    read_one(a + 8);
    if (rd.last_rsp.rdata[31:0] !== 32'h1a_0002)
      fail("SC after an LR of a Shared line not read back");
    if (l2.last_op.exists(line_of(a))) begin
      fail($sformatf("SC after the LR's upgrade asked %s", l2.last_op[line_of(a)].name()));
    end
    ccfg.snoop_en = en;
    $display("%s: directed LRs done at cycle %0d", Name, vif.cycle);
  endtask

  // A store to the Shared line at a whose upgrade the L2 answers with an error (forced for the
  // next CleanUnique, or for every one of the line): the interface chapter, Transactions: the
  // store cannot be performed; it is reported (a fatal memory-side event) and bounded in time
  // (one CleanUnique; the drain and reads go on), and the word keeps its old value.
  task automatic store_upg_err(logic [31:0] a, logic [31:0] d, string what);
    logic        [31:0] old;
    int unsigned        n_cu;
    old  = refm.word(a);
    n_cu = l2.n_req[ib_coh_pkg::COH_CLEAN_UNIQUE];
    ev.axi_ev.delete();
    st.push(a, 4, d);
    quiesce();
    expect_event(EKIND_BUS, ECLS_FATAL, what);
    wait_cycles(300);
    if (l2.n_req[ib_coh_pkg::COH_CLEAN_UNIQUE] != n_cu + 1) begin
      fail($sformatf(
           "%s: %0d CleanUniques, expected one", what, l2.n_req[ib_coh_pkg::COH_CLEAN_UNIQUE] - n_cu
           ));
    end
    refm.forget_word(a, old);
    read_one(a);
    if (rd.last_rsp.rdata[31:0] !== old) begin
      fail($sformatf(
           "%s: %h read %h, expected the old word %h", what, a, rd.last_rsp.rdata[31:0], old));
    end
  endtask

  // Directed upgrade errors (shared and snoop modes, no snoops): a store waiting for an upgrade
  // answered with an error, then a store to the same line that succeeds; every CleanUnique of a
  // line answered with an error: each store is lost and reported once, an SC fails, an AMO
  // faults, LRs are answered (never an endless retry); stores merged into a ReadShared granted
  // Shared whose upgrade fails are lost and reported (fatal).
  task automatic directed_upg_errors();
    logic        [31:0] a;
    logic        [31:0] old;
    dcs_rsp_t           rsp;
    bit                 en;
    int unsigned        lm;
    en            = ccfg.snoop_en;
    ccfg.snoop_en = 0;
    settle();
    a = cfg.line_addr(6, cfg.set_pool[2]);
    cbo(DCS_CBO_INVAL, a);
    l2.force_grant = 1 + ib_coh_pkg::COH_GRANT_SHARED;
    read_one(a);
    settle();
    l2.force_cu_err = 1;
    store_upg_err(a + 4, 32'h0e_0001, "store to a Shared line, upgrade answered with an error");
    st.push(a + 4, 4, 32'h0e_0002);
    quiesce();
    read_one(a + 4);
    if (rd.last_rsp.rdata[31:0] !== 32'h0e_0002) fail("store after a failed upgrade not performed");
    // Every CleanUnique of the line fails
    a = cfg.line_addr(7, cfg.set_pool[2]);
    cbo(DCS_CBO_INVAL, a);
    l2.force_grant = 1 + ib_coh_pkg::COH_GRANT_SHARED;
    read_one(a);
    settle();
    l2.cu_err_line_valid = 1;
    l2.cu_err_line       = line_of(a);
    store_upg_err(a + 4, 32'h0e_0003, "store, every upgrade of the line fails");
    store_upg_err(a + 12, 32'h0e_0004, "second store, every upgrade of the line fails");
    ev.axi_ev.delete();
    read_lr(a + 8);
    settle();
    seq.op(DCS_SC, a + 8, AMO_SWAP, 32'h0e_0005, rsp);
    if (rsp.err || !rsp.sc_fail) begin
      fail($sformatf(
           "SC, every upgrade of its line fails: err %0b sc_fail %0b", rsp.err, rsp.sc_fail));
    end
    expect_event(EKIND_BUS, ECLS_UNCORRECTED, "upgrades of an LR and an SC answered with errors");
    seq.op(DCS_AMO, a + 16, AMO_ADD, 32'd1, rsp);
    if (!rsp.err) fail("AMO, every upgrade of its line fails: no err");
    expect_event(EKIND_BUS, ECLS_UNCORRECTED, "upgrade of an AMO answered with an error");
    read_one(a + 16);
    l2.cu_err_line_valid = 0;
    // Stores merged into a ReadShared granted Shared, its upgrade answered with an error
    a                    = cfg.line_addr(6, cfg.set_pool[3]);
    cbo(DCS_CBO_INVAL, a);
    settle();
    ev.axi_ev.delete();
    old             = refm.word(a + 4);
    lm              = ccfg.lat_max;
    ccfg.lat_max    = 40;
    l2.force_grant  = 1 + ib_coh_pkg::COH_GRANT_SHARED;
    l2.force_cu_err = 1;
    rd.force_addr.push_back(a);
    rd.force_lock.push_back(1'b0);
    st.push(a + 4, 4, 32'h0e_0006);
    quiesce();
    expect_event(EKIND_BUS, ECLS_FATAL, "stores of a ReadShared granted Shared, upgrade failed");
    ccfg.lat_max = lm;
    settle();
    refm.forget_word(a + 4, old);
    read_one(a + 4);
    if (rd.last_rsp.rdata[31:0] !== old) begin
      fail($sformatf(
           "store lost with a failed upgrade: %h read %h, expected the old word %h",
           a + 4,
           rd.last_rsp.rdata[31:0],
           old
           ));
    end
    wait_cycles(50);
    if (ev.axi_ev.size() != 0) fail("more memory-side events than upgrade errors");
    ccfg.snoop_en = en;
    $display("%s: directed upgrade errors done at cycle %0d", Name, vif.cycle);
  endtask

  // Directed errors: an error answer of every beat of a fill (the read answers err, a memory-side
  // event of the MSHR, the line not allocated: the next read refetches); the same flagged a
  // timeout; an error answer of a device read; an error completion of an uncached store
  // (imprecise, fatal).
  task automatic directed_errors();
    logic        [31:0] a;
    int unsigned        n;
    quiesce();
    settle();
    ev.axi_ev.delete();
    a = cfg.line_addr(RoTag0, cfg.set_pool[3]) + 8;
    cbo(DCS_CBO_INVAL, a);
    l2.force_rd_err = 1;
    read_one(a);
    if (!rd.last_rsp.err) fail($sformatf("read of %h with an error fill: no err", a));
    expect_event(EKIND_BUS, ECLS_UNCORRECTED, "error answer of a fill");
    n = l2.n_req[ib_coh_pkg::COH_READ_SHARED] + l2.n_req[ib_coh_pkg::COH_READ_UNIQUE];
    read_one(a);
    if (rd.last_rsp.err) fail($sformatf("read of %h after a failed fill: err", a));
    if (l2.n_req[ib_coh_pkg::COH_READ_SHARED] + l2.n_req[ib_coh_pkg::COH_READ_UNIQUE] != n + 1)
    begin
      fail("the line of a failed fill was allocated");
    end
    a = cfg.line_addr(RoTag0 + 1, cfg.set_pool[3]) + 4;
    cbo(DCS_CBO_INVAL, a);
    l2.force_rd_err = 1;
    l2.force_tmo    = 1;
    read_one(a);
    if (!rd.last_rsp.err) fail($sformatf("read of %h with a timed-out fill: no err", a));
    expect_event(EKIND_TIMEOUT, ECLS_UNCORRECTED, "timeout answer of a fill");
    l2.force_rd_err = 1;
    seq.dev(1'b0, DevBase + DevErrOff + 'h20, 4'hf, '0);
    if (!seq.dev_rsp.err) fail("device read with an error answer: no err");
    expect_event(EKIND_BUS, ECLS_UNCORRECTED, "error answer of a device read");
    walk(COP_DC_FLUSH);
    vif.ctl.dc_en  = 1'b0;
    l2.force_b_err = 1;
    st.push(cfg.line_addr(RoTag0 + 2, cfg.set_pool[0]) + 4, 4, 32'h1);
    quiesce();
    expect_event(EKIND_BUS, ECLS_FATAL, "error completion of an uncached store");
    vif.ctl.dc_en = 1'b1;
    wait_cycles(50);
    if (ev.axi_ev.size() != 0) fail("more memory-side events than errors");
    $display("%s: directed errors done at cycle %0d", Name, vif.cycle);
  endtask

  // Snoops while the L2 takes no request and answers none (rule 3: the snoop channels never wait
  // for the request and response channels, a snoop never waits for the L1's own misses); the
  // snoop agent's time limit fails a snoop that waits.
  task automatic stall_phase(int unsigned n);
    int unsigned rp;
    int unsigned bp;
    rp = ccfg.req_ready_pct;
    bp = ccfg.beat_pct;
    for (int i = 0; i < n; i++) begin
      cfg.rd_en    = 1;
      cfg.st_en    = 1;
      ccfg.snp_pct = 20;
      wait_cycles(100 + $urandom_range(200));
      ccfg.req_ready_pct = $urandom_range(1) != 0 ? 0 : rp;
      ccfg.beat_pct      = ccfg.req_ready_pct != 0 ? 0 : bp;
      wait_cycles(ccfg.snp_limit + $urandom_range(100));
      ccfg.req_ready_pct = rp;
      ccfg.beat_pct      = bp;
      ccfg.snp_pct       = 6;
      quiesce();
    end
    $display("%s: snoops under stalled requests done at cycle %0d (snoops %0d)", Name, vif.cycle,
             snp.n_snp);
  endtask

  task automatic random_op();
    logic        [31:0] a;
    int unsigned        k;
    a = cfg.rw_line() + 4 * $urandom_range(7);
    k = $urandom_range(99);
    if (!cfg.dc_en) begin
      if (k < 40) begin
        vif.ctl.dc_en = 1'b1;
        cfg.dc_en     = 1;
      end else if (k < 70) begin
        seq.dev(1'($urandom_range(1)), DevBase + 4 * $urandom_range('h7f), 4'hf, $urandom());
      end
      return;
    end
    if (k < 20) amo(a, ib_amo_op_e'($urandom_range(8)), $urandom());
    else if (k < 35) lr_sc(a, $urandom());
    else if (k < 45) cbo(DCS_CBO_CLEAN, a);
    else if (k < 55) cbo(DCS_CBO_FLUSH, a);
    else if (k < 62) begin
      cbo(DCS_CBO_CLEAN, a);
      cbo(DCS_CBO_INVAL, a);
    end else if (k < 66) clean_all();
    else if (k < 70) begin
      walk($urandom_range(1) != 0 ? COP_DC_CLEAN : COP_DC_FLUSH);
      settle();
      seq.check_all("walk");
    end else if (k < 72) begin
      walk(COP_DC_CLEAN);
      walk(COP_DC_INVAL);
    end else if (k < 82) begin
      seq.dev(1'($urandom_range(1)), DevBase + 4 * $urandom_range('h7f), 4'($urandom_range(1
              ) != 0 ? 4'hf : (4'h1 << $urandom_range(3))), $urandom());
    end else if (k < 85) begin
      // Disabled once the cache holds nothing (flush walk): uncached loads and stores
      walk(COP_DC_FLUSH);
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
    $display("%s: %s done at cycle %0d (reads %0d, stores %0d, snoops %0d)", Name, what, vif.cycle,
             rd.n_rd, st.n_st, snp.n_snp);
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

  function automatic void report();
    $display("%s: mode %s: requests ReadShared %0d ReadUnique %0d CleanUnique %0d %s %0d %s %0d)",
             Name, mode, l2.n_req[ib_coh_pkg::COH_READ_SHARED],
             l2.n_req[ib_coh_pkg::COH_READ_UNIQUE], l2.n_req[ib_coh_pkg::COH_CLEAN_UNIQUE],
             "(with data", l2.n_cu_data, "with an error", l2.n_cu_err);
    $display("%s: requests WriteBack %0d (data dropped %0d) Evict %0d (silent %0d) %s %0d %s %0d",
             Name, l2.n_req[ib_coh_pkg::COH_WRITE_BACK], l2.n_wb_dropped,
             l2.n_req[ib_coh_pkg::COH_EVICT], l2.n_silent, "ReadNoSnoop",
             l2.n_req[ib_coh_pkg::COH_READ_NO_SNOOP], "WriteNoSnoop",
             l2.n_req[ib_coh_pkg::COH_WRITE_NO_SNOOP]);
    $display("%s: grants Shared %0d Exclusive %0d Modified %0d; acknowledges %0d", Name,
             l2.n_grant[ib_coh_pkg::COH_GRANT_SHARED], l2.n_grant[ib_coh_pkg::COH_GRANT_EXCLUSIVE],
             l2.n_grant[ib_coh_pkg::COH_GRANT_MODIFIED], l2.n_ack);
    snp.report();
    $display("%s: reads %0d (killed %0d, err %0d), stores %0d, evictions %0d, walks %0d", Name,
             rd.n_rd, rd.n_killed, rd.n_err, st.n_st, seq.n_evict, seq.n_walk);
    $display("%s: AMO %0d SC %0d (failed %0d) clean %0d flush %0d inval %0d fence.i %0d dev %0d",
             Name, seq.n_op[DCS_AMO], seq.n_op[DCS_SC], seq.n_sc_fail, seq.n_op[DCS_CBO_CLEAN],
             seq.n_op[DCS_CBO_FLUSH], seq.n_op[DCS_CBO_INVAL], seq.n_op[DCS_CLEAN_ALL], seq.n_dev);
    $display("%s: sequenced answers again %0d", Name, seq.n_again);
    $display("%s: data bytes checked %0d, error answers %0d, resets %0d, cycles %0d", Name,
             refm.n_data_checks, l2.n_err, n_resets, vif.cycle);
  endfunction

  // The states each mode must reach.
  function automatic void check_cov();
    if (l2.n_grant[ib_coh_pkg::COH_GRANT_EXCLUSIVE] == 0) fail("coverage: no Exclusive grant");
    if (l2.n_req[ib_coh_pkg::COH_WRITE_BACK] == 0) fail("coverage: no WriteBack");
    if (mode == "excl") return;
    if (l2.n_req[ib_coh_pkg::COH_EVICT] == 0) fail("coverage: no Evict");
    if (l2.n_grant[ib_coh_pkg::COH_GRANT_MODIFIED] == 0) fail("coverage: no Modified grant");
    if (mode == "mei") begin
      snp.check_cov(1);
      return;
    end
    if (l2.n_grant[ib_coh_pkg::COH_GRANT_SHARED] == 0) fail("coverage: no Shared grant");
    if (l2.n_req[ib_coh_pkg::COH_CLEAN_UNIQUE] == 0) fail("coverage: no CleanUnique");
    if (mode == "shared") return;
    snp.check_cov(0);
  endfunction

  task automatic run();
    trace_on = $value$plusargs("dc_trace_line=%h", trace_line);
    $display("%s: coherent D-cache bench, mode %s", Name, mode);
    reset_dut(5);
    directed();
    if (mode inside {"shared", "snoop"}) begin
      directed_ops();
      directed_lr();
      directed_upg_errors();
    end
    if (mode == "snoop") directed_snoop_upgrade();
    directed_errors();
    random_phase("random traffic", 50);
    ccfg.lat_max       = 40;
    ccfg.beat_pct      = 40;
    ccfg.req_ready_pct = 40;
    random_phase("random traffic, slow L2", 15);
    ccfg.lat_max       = 12;
    ccfg.beat_pct      = 80;
    ccfg.req_ready_pct = 70;
    ccfg.rd_err_pct    = 15;
    ccfg.comp_err_pct  = 3;
    ccfg.tmo_pct       = 30;
    random_phase("random traffic with error answers", 20);
    quiesce();
    settle();
    wait_cycles(100);
    ccfg.rd_err_pct   = 0;
    ccfg.comp_err_pct = 0;
    ccfg.tmo_pct      = 0;
    if (mode inside {"snoop", "mei"}) stall_phase(8);
    reset_phase(4);
    quiesce();
    walk(COP_DC_FLUSH);
    settle();
    seq.check_all("final flush walk");
    l2.check_end();
    report();
    check_cov();
    tb_pass(Name);
  endtask
endclass : ib_dcc_test
