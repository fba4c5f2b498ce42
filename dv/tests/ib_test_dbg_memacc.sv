// ib_test_dbg_memacc: abstract memory access (run-control debug chapter, Abstract commands)
// under the program dbg_absmem with the reference-model scoreboard. At each EBREAK halt
// (DCTRL.EBREAKM) the test accesses memory through ABSCMD / ABSADDR / ABSDATA0; every read of
// memory the model holds is compared with it, every write is given to it, and the program's
// later loads of the written bytes are checked by the scoreboard:
//  * sync1: 8, 16 and 32-bit reads, with POSTINC, of the D-cache line the program dirtied (AXI
//    memory, coherent), of DTCM and ITCM; 8, 16 and 32-bit writes into all three (the program
//    loads them);
//  * sync2 (D-cache disabled by the program): AXI memory uncached (the AXI memory model must
//    hold the written words), the AXI device region (read data from, and writes into, the AXI
//    memory model), the peripheral port (against the agent's register file) and the core-local
//    page (the machine timer's PRESCALE written and read back); each device access appears
//    once on its bus; the program's AXI device store after the debugger's device write is
//    compared with its own bus write (the D-cache checker leaves out the writes made while
//    the core is halted) and reaches the memory model;
//  * sync3: ERR 3 for misaligned addresses, unmapped addresses, past the end of a TCM and for a
//    locked PMP entry without permissions, with ABSADDR not incremented; ERR 4 for a SLVERR
//    read and a DECERR write on the AXI device region, for a peripheral-port error, for a DTCM
//    word with an uncorrectable ECC error (two code bits flipped by backdoor) and for an AXI
//    device read whose response comes only after the fault collector's AXI timeout; ERR 2
//    for ABSCMD and ABSDATA0 written while a command (a slow peripheral read) is busy, with
//    reads while busy returning the current contents and the running command completing;
//    SIZE 3 and TYPE 2 are ERR 5; a resume requested while a command is busy waits for it (no
//    record before its response).
class ib_test_dbg_memacc extends ib_test_base;

  localparam bit [31:0] Axi = 32'h8000_4000;  // the program's DBG_AXI line
  localparam bit [31:0] AxiDev = 32'h6000_0400;
  localparam bit [31:0] AxiDevSt = 32'h6000_0418;  // the program's device store (dbg_absmem)
  localparam bit [31:0] AxiDevVal = 32'h2468_ace1;
  localparam bit [31:0] Periph = 32'h4000_0040;
  localparam bit [31:0] PeriphErr = 32'h4f00_0010;  // the peripheral agent's error window
  localparam bit [31:0] Prescale = 32'h2000_1014;  // machine timer page, PRESCALE
  localparam int unsigned SlowLat = 150;  // below the peripheral port's timeout
  localparam int unsigned TmoLate = 8000;  // past the AXI timeout's reset value
  localparam int unsigned TmoPolls = 4000;  // ABSSTATUS reads while the timeout runs

  ib_dbg_ops dbg;

  function new(ib_tb_vifs vifs);
    super.new("dbg_memacc", vifs);
    max_cycles = 3_000_000;
  endfunction

  // Checked memory read of 1 << sz bytes: ERR and, where the model holds the bytes, the value.
  task rd_chk(bit [31:0] addr, int unsigned sz, output bit [31:0] v, input bit postinc = 1'b0);
    bit          [ 2:0] err;
    bit          [31:0] a;
    int unsigned        exp;
    int unsigned        pred;
    int                 exp_err;
    if (ib_pkg::ib_region(env.cfg, addr) == ib_pkg::REGION_AXIMEM) begin
      ib_ref_dpi_pkg::ib_ref_set_backing32(addr & ~32'h3, env.ext_mem.read32(addr & ~32'h3));
    end
    dbg.mem_access(1'b0, addr, sz, 32'h0, v, err, postinc);
    exp_err = ib_ref_dpi_pkg::ib_ref_dbg_mem_read(addr, 1 << sz, v, exp, pred);
    check(err == 3'(exp_err), $sformatf(
          "read%0d %h: ERR %0d, expected %0d", 8 << sz, addr, err, exp_err));
    if (err == 0 && pred != 0) begin
      check(v == exp, $sformatf("read%0d %h: %h, expected %h", 8 << sz, addr, v, exp));
    end
    dbg.rd_ok(ib_dbg_ops::AbsAddr, a);
    check(a == ((postinc && err == 0) ? addr + (1 << sz) : addr), $sformatf(
          "read%0d %h: ABSADDR %h after the command (POSTINC %0d, ERR %0d)",
          8 << sz,
          addr,
          a,
          postinc,
          err
          ));
  endtask

  // Checked memory write: ERR as the model predicts; the model takes the write.
  task wr_chk(bit [31:0] addr, int unsigned sz, bit [31:0] data, input bit postinc = 1'b0);
    bit [ 2:0] err;
    bit [31:0] unused;
    bit [31:0] a;
    int        exp_err = ib_ref_dpi_pkg::ib_ref_dbg_mem_write(addr, 1 << sz, data);
    dbg.mem_access(1'b1, addr, sz, data, unused, err, postinc);
    check(err == 3'(exp_err), $sformatf(
          "write%0d %h = %h: ERR %0d, expected %0d", 8 << sz, addr, data, err, exp_err));
    dbg.rd_ok(ib_dbg_ops::AbsAddr, a);
    check(a == ((postinc && err == 0) ? addr + (1 << sz) : addr), $sformatf(
          "write%0d %h: ABSADDR %h after the command", 8 << sz, addr, a));
  endtask

  // A command expected to end with err (errors the model does not predict: bus errors).
  task expect_err(bit write, bit [31:0] addr, int unsigned sz, bit [2:0] exp, string what);
    bit [ 2:0] err;
    bit [31:0] v;
    bit [31:0] a;
    dbg.mem_access(write, addr, sz, 32'h5a5a_5a5a, v, err, 1'b1);
    check(err == exp, $sformatf("%s at %h: ERR %0d, %0d expected", what, addr, err, exp));
    dbg.rd_ok(ib_dbg_ops::AbsAddr, a);
    check(a == addr, $sformatf("%s: ABSADDR %h incremented after an error", what, a));
  endtask

  // The peripheral-port access of an abstract command: one, with this address, direction and
  // (writes) data; returns the read data.
  function bit [31:0] periph_access(bit [31:0] addr, bit we, bit [31:0] wdata, bit [3:0] be);
    ib_periph_pkg::ib_periph_txn t;
    if (env.periph.mon.done_q.size() != 1) begin
      fail($sformatf(
           "abstract access at %h: %0d peripheral accesses seen", addr, env.periph.mon.done_q.size()
           ));
      env.periph.mon.done_q.delete();
      return 0;
    end
    t = env.periph.mon.done_q.pop_front();
    check(
        t.addr[31:2] == addr[31:2] && t.we == we && t.be == be &&
              (!we || (t.wdata & {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}}) ==
                   (wdata & {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}})),
        $sformatf("abstract access at %h: the peripheral port saw %s", addr, t.sprint()));
    return t.rdata;
  endfunction

  // Drops the AXI data master's device reads the monitor kept for an abstract read.
  function void drop_axi_dev_reads();
    for (int i = env.axi_d.mon.done_q.size() - 1; i >= 0; i--) begin
      if (ib_pkg::ib_region(env.cfg, env.axi_d.mon.done_q[i].addr) == ib_pkg::REGION_AXIDEV) begin
        env.axi_d.mon.done_q.delete(i);
      end
    end
  endfunction

  // ERR 4 from an uncorrectable ECC error: two code bits of the DTCM word at addr (one the
  // program no longer uses) flipped by backdoor; a word read is ERR 4 with ABSADDR unchanged.
  // The word's code is restored afterwards.
  task ecc_err(bit [31:0] addr);
    bit          [38:0] code = env.loader.read_raw(addr);
    int unsigned        b1 = $urandom_range(38, 0);
    int unsigned        b2 = (b1 + $urandom_range(38, 1)) % 39;
    env.loader.write_raw(addr, code ^ (39'(1) << b1) ^ (39'(1) << b2));
    expect_err(1'b0, addr, 2, ib_dbg_ops::ErrBus, "uncorrectable DTCM read");
    env.loader.write_raw(addr, code);
  endtask

  // ERR 4 from an AXI response that does not come in time: the memory model answers the read
  // of an AXI device word TmoLate cycles late, past the fault collector's AXI timeout (its reset
  // value), which completes the command with an error. ABSADDR stays; the late response is
  // awaited (the master ends it) before the test goes on.
  task axi_timeout_err();
    bit          [ 2:0] err;
    bit          [31:0] a;
    int unsigned        n_late = env.axi_d.drv.n_late;
    bit          [31:0] addr = AxiDev + 32'h100;
    env.axi_d.cfg.add_drop_rule(1'b0, addr, 4, 1, TmoLate);
    dbg.wr_ok(ib_dbg_ops::AbsAddr, addr);
    dbg.abs_run(ib_dbg_ops::cmd_mem(1'b0, 2, 1'b1), err, TmoPolls);
    check(err == ib_dbg_ops::ErrBus, $sformatf(
          "AXI read timeout at %h: ERR %0d, 4 expected", addr, err));
    dbg.rd_ok(ib_dbg_ops::AbsAddr, a);
    check(a == addr, $sformatf("AXI read timeout: ABSADDR %h incremented after an error", a));
    if (err != ib_dbg_ops::ErrNone) dbg.abs_clear();
    for (int unsigned i = 0; i < 4 * TmoLate && env.axi_d.drv.n_late == n_late; i++) begin
      @(posedge vifs.probe.clk);
    end
    check(env.axi_d.drv.n_late != n_late, "AXI read timeout: the late response never came");
    drop_axi_dev_reads();
  endtask

  task sync1(ib_mem_image img);
    bit [31:0] v;
    bit [31:0] d = img.sym("dbg_dtcm");
    bit [31:0] i = img.sym("dbg_itcm");
    // Reads: the dirty line (coherent), DTCM and ITCM, every size, with POSTINC
    for (int k = 0; k < 4; k++) rd_chk(Axi + 4 * k, 2, v, 1'b1);
    for (int k = 0; k < 8; k++) rd_chk(Axi + 2 * k, 1, v, 1'b1);
    for (int k = 0; k < 12; k++) rd_chk(Axi + k, 0, v, k % 2);
    for (int k = 0; k < 4; k++) rd_chk(d + 4 * k, 2, v, 1'b1);
    rd_chk(d + 6, 1, v);
    rd_chk(d + 13, 0, v);
    for (int k = 0; k < 4; k++) rd_chk(i + 4 * k, 2, v, 1'b1);
    rd_chk(i + 2, 1, v);
    rd_chk(i + 7, 0, v);
    // Writes the program loads
    wr_chk(d, 2, $urandom, 1'b1);
    wr_chk(d + 4, 1, $urandom);
    wr_chk(d + 6, 0, $urandom);
    wr_chk(d + 7, 0, $urandom);
    wr_chk(d + 8, 2, $urandom);
    wr_chk(d + 12, 0, $urandom, 1'b1);
    wr_chk(d + 14, 1, $urandom);
    wr_chk(Axi, 2, $urandom);
    wr_chk(Axi + 4, 1, $urandom, 1'b1);
    wr_chk(Axi + 9, 0, $urandom);
    wr_chk(Axi + 12, 2, $urandom);
    wr_chk(Axi + 16, 2, $urandom);
    wr_chk(i, 2, $urandom);
    wr_chk(i + 4, 1, $urandom);
    wr_chk(i + 9, 0, $urandom);
    // Read back through the debugger as well
    rd_chk(d, 2, v);
    rd_chk(Axi + 4, 2, v);
    rd_chk(i + 8, 2, v);
  endtask

  task sync2();
    bit [31:0] v;
    bit [31:0] w;
    bit [ 2:0] err;
    int        idx;
    // AXI memory uncached: written words reach the AXI memory model.
    wr_chk(Axi + 32'h40, 2, $urandom);
    wr_chk(Axi + 32'h44, 1, $urandom);
    wr_chk(Axi + 32'h46, 0, $urandom);
    wr_chk(Axi + 32'h48, 2, $urandom);
    for (int k = 0; k < 3; k++) begin
      w = env.ext_mem.read32(Axi + 32'h40 + 4 * k);
      check(w == {ib_ref_dpi_pkg::ib_ref_mem_read8(Axi + 32'h43 + 4 * k
            ), ib_ref_dpi_pkg::ib_ref_mem_read8(Axi + 32'h42 + 4 * k
            ), ib_ref_dpi_pkg::ib_ref_mem_read8(Axi + 32'h41 + 4 * k
            ), ib_ref_dpi_pkg::ib_ref_mem_read8(Axi + 32'h40 + 4 * k)}, $sformatf(
            "uncached write %h: the AXI memory holds %h", Axi + 32'h40 + 4 * k, w));
    end
    rd_chk(Axi + 32'h40, 2, v);
    rd_chk(Axi, 2, v);
    // AXI device region: reads from and writes into the AXI memory model
    for (int k = 0; k < 3; k++) begin
      w = env.ext_mem.read32(AxiDev + 4 * k);
      dbg.mem_access(1'b0, AxiDev + 4 * k, 2, 0, v, err);
      check(err == 0 && v == w, $sformatf(
            "AXI device read %h: ERR %0d %h, memory %h", AxiDev + 4 * k, err, v, w));
    end
    dbg.mem_access(1'b0, AxiDev + 2, 1, 0, v, err);
    w = env.ext_mem.read32(AxiDev);
    check(err == 0 && v == {16'h0, w[31:16]}, $sformatf(
          "AXI device read16 %h: ERR %0d %h, memory word %h", AxiDev + 2, err, v, w));
    drop_axi_dev_reads();
    w = $urandom;
    dbg.mem_access(1'b1, AxiDev + 32'h10, 2, w, v, err);
    check(err == 0 && env.ext_mem.read32(AxiDev + 32'h10) == w, $sformatf(
          "AXI device write %h = %h: ERR %0d, memory %h",
          AxiDev + 32'h10,
          w,
          err,
          env.ext_mem.read32(
              AxiDev + 32'h10
          )
          ));
    void'(ib_ref_dpi_pkg::ib_ref_dbg_mem_write(AxiDev + 32'h10, 4, w));
    // Peripheral port: against the agent's register file
    idx = env.periph.drv.reg_index(Periph);
    dbg.mem_access(1'b0, Periph, 2, 0, v, err);
    check(err == 0 && v == env.periph.drv.regs[idx], $sformatf(
          "peripheral read %h: ERR %0d %h, register %h", Periph, err, v, env.periph.drv.regs[idx]));
    void'(periph_access(Periph, 1'b0, 0, 4'hf));
    w = $urandom;
    dbg.mem_access(1'b1, Periph + 2, 1, w, v, err);
    check(err == 0 && env.periph.drv.regs[idx][31:16] == w[15:0], $sformatf(
          "peripheral write16 %h = %h: ERR %0d, register %h",
          Periph + 2,
          w,
          err,
          env.periph.drv.regs[idx]
          ));
    void'(periph_access(Periph + 2, 1'b1, w << 16, 4'hc));
    dbg.mem_access(1'b0, Periph + 3, 0, 0, v, err);
    check(err == 0 && v == {24'h0, env.periph.drv.regs[idx][31:24]}, $sformatf(
          "peripheral read8 %h: ERR %0d %h", Periph + 3, err, v));
    void'(periph_access(Periph + 3, 1'b0, 0, 4'h8));
    // Core-local page: the machine timer's PRESCALE
    w = 32'h0000_1234;
    dbg.mem_access(1'b1, Prescale, 2, w, v, err);
    check(err == 0, $sformatf("PRESCALE write: ERR %0d", err));
    dbg.mem_access(1'b0, Prescale, 2, 0, v, err);
    check(err == 0 && v == w, $sformatf("PRESCALE read: ERR %0d %h, %h written", err, v, w));
    dbg.mem_access(1'b1, Prescale, 2, 0, v, err);
    check(env.local_mon.done_q.size() == 3, $sformatf(
          "%0d core-local accesses for 3 abstract commands", env.local_mon.done_q.size()));
    env.local_mon.done_q.delete();
  endtask

  task sync3(ib_mem_image img);
    bit [31:0] v;
    bit [31:0] a;
    bit [ 2:0] err;
    bit [31:0] d = img.sym("dbg_dtcm");
    int        idx;
    // The program's AXI device store after sync2 (after the debugger's device write; the
    // D-cache checker compared it with its own bus write) reached the memory model.
    check(env.ext_mem.read32(AxiDevSt) == AxiDevVal, $sformatf(
          "program AXI device store at %h after an abstract command: memory %h, %h expected",
          AxiDevSt,
          env.ext_mem.read32(
              AxiDevSt
          ),
          AxiDevVal
          ));
    // ERR 3: misaligned, unmapped, past the end of a TCM
    rd_chk(d + 1, 1, v, 1'b1);
    rd_chk(d + 2, 2, v, 1'b1);
    wr_chk(d + 3, 1, $urandom, 1'b1);
    wr_chk(d + 1, 2, $urandom, 1'b1);
    rd_chk(32'h3000_0000, 2, v, 1'b1);
    wr_chk(32'h3000_0000, 0, $urandom, 1'b1);
    rd_chk(env.cfg.DtcmBase + env.cfg.DtcmBytes, 2, v, 1'b1);
    wr_chk(env.cfg.ItcmBase + env.cfg.ItcmBytes + 4, 2, $urandom, 1'b1);
    // ERR 3: a PMP denial. A locked NA4 entry without permissions binds M-mode too (entry 0,
    // over a word the program does not use; the entries are written by abstract commands, so
    // the model has them as well).
    dbg.reg_write_chk(16'h3B0, (d + 28) >> 2, "pmpaddr0");
    dbg.reg_write_chk(16'h3A0, 32'h0000_0090, "pmpcfg0");
    rd_chk(d + 28, 2, v, 1'b1);
    wr_chk(d + 28, 0, $urandom, 1'b1);
    rd_chk(d + 24, 2, v, 1'b1);
    // ERR 4: bus errors
    env.axi_d.cfg.add_err_rule(1'b0, AxiDev + 32'h80, 4, ib_pkg::AXI_RESP_SLVERR);
    env.axi_d.cfg.add_err_rule(1'b1, AxiDev + 32'hc0, 4, ib_pkg::AXI_RESP_DECERR);
    expect_err(1'b0, AxiDev + 32'h80, 2, ib_dbg_ops::ErrBus, "SLVERR read");
    expect_err(1'b1, AxiDev + 32'hc0, 2, ib_dbg_ops::ErrBus, "DECERR write");
    drop_axi_dev_reads();
    expect_err(1'b0, PeriphErr, 2, ib_dbg_ops::ErrBus, "peripheral error read");
    void'(periph_access(PeriphErr, 1'b0, 0, 4'hf));
    expect_err(1'b1, PeriphErr + 4, 2, ib_dbg_ops::ErrBus, "peripheral error write");
    void'(periph_access(PeriphErr + 4, 1'b1, 32'h5a5a_5a5a, 4'hf));
    ecc_err(d + 20);
    axi_timeout_err();
    // ERR 5
    dbg.wr_ok(ib_dbg_ops::AbsAddr, d);
    dbg.abs_run(ib_dbg_ops::cmd_mem(1'b0, 3, 1'b0), err);
    check(err == ib_dbg_ops::ErrUnsupported, $sformatf("SIZE 3: ERR %0d", err));
    dbg.abs_clear();
    dbg.abs_run(32'h2000_0000, err);
    check(err == ib_dbg_ops::ErrUnsupported, $sformatf("TYPE 2: ERR %0d", err));
    dbg.abs_clear();
    // ERR 2: commands and ABSDATA0 while busy; the running command completes.
    idx = env.periph.drv.reg_index(Periph + 4);
    env.periph.cfg.lat_q.push_back(SlowLat);
    dbg.wr_ok(ib_dbg_ops::AbsAddr, Periph + 4);
    dbg.wr_ok(ib_dbg_ops::AbsData0, 32'hdead_beef);
    dbg.wr_ok(ib_dbg_ops::AbsCmd, ib_dbg_ops::cmd_mem(1'b0, 2, 1'b1));
    dbg.rd_ok(ib_dbg_ops::AbsStatus, v);
    check(v[ib_dbg_ops::AbsBusy], $sformatf("ABSSTATUS %h during a slow read: not BUSY", v));
    dbg.rd_ok(ib_dbg_ops::AbsAddr, a);
    check(a == Periph + 4, $sformatf("ABSADDR %h read while busy", a));
    dbg.wr_ok(ib_dbg_ops::AbsData0, 32'h1111_2222);
    dbg.wr_ok(ib_dbg_ops::AbsCmd, ib_dbg_ops::cmd_mem(1'b1, 2, 1'b0));
    dbg.abs_run(ib_dbg_ops::cmd_mem(1'b0, 2, 1'b0), err, 400);
    check(err == ib_dbg_ops::ErrBusy, $sformatf("commands while busy: ERR %0d, 2 expected", err));
    dbg.rd_ok(ib_dbg_ops::AbsData0, v);
    check(v == env.periph.drv.regs[idx], $sformatf(
          "the busy read returned %h, register %h", v, env.periph.drv.regs[idx]));
    dbg.rd_ok(ib_dbg_ops::AbsAddr, a);
    check(a == Periph + 8, $sformatf("ABSADDR %h after the busy POSTINC read", a));
    void'(periph_access(Periph + 4, 1'b0, 0, 4'hf));
    dbg.abs_clear();
  endtask

  // A resume requested while a command is busy waits until it has completed.
  task resume_busy(ib_mem_image img);
    bit                          [31:0] v;
    bit                          [31:0] st;
    longint unsigned                    n0;
    longint unsigned                    t0 = cycle();
    longint unsigned                    t_run;
    ib_periph_pkg::ib_periph_txn        t;
    env.periph.cfg.lat_q.push_back(SlowLat);
    dbg.wr_ok(ib_dbg_ops::AbsAddr, Periph + 8);
    dbg.wr_ok(ib_dbg_ops::AbsCmd, ib_dbg_ops::cmd_mem(1'b0, 2, 1'b0));
    dbg.wr_ok(ib_dbg_ops::Dpc, img.sym("dbg_sync3") + 4);
    ib_ref_dpi_pkg::ib_ref_dbg_set_pc(img.sym("dbg_sync3") + 4);
    n0 = dbg.n_rec;
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::EbreakM | ib_dbg_ops::ResumeReq);
    // HALTED must stay set until the command's response has come.
    while (vifs.probe.dbg_halted === 1'b1 && cycle() < t0 + 10 * SlowLat) clks(1);
    t_run = cycle();
    while (env.periph.mon.done_q.size() == 0 && cycle() < t0 + 10 * SlowLat) clks(1);
    if (env.periph.mon.done_q.size() == 0) begin
      fail("no peripheral response to the busy command");
      return;
    end
    t = env.periph.mon.done_q[0];
    check(t_run > t.t_rsp, $sformatf(
          "the core resumed at cycle %0d, the busy command's response came at %0d", t_run, t.t_rsp
          ));
    dbg.rd_ok(ib_dbg_ops::AbsData0, v);
    check(v == t.rdata, $sformatf("ABSDATA0 %h after the resume, the port answered %h", v, t.rdata
          ));
    void'(periph_access(Periph + 8, 1'b0, 0, 4'hf));
    dbg.rd_ok(ib_dbg_ops::Dstatus, st);
    check(st[ib_dbg_ops::StResumeAck], $sformatf("DSTATUS %h: no RESUMEACK", st));
  endtask

  task body();
    ib_mem_image        img;
    int                 code;
    bit                 ok;
    bit          [31:0] ctl = ib_dbg_ops::EbreakM;
    reset_dut();
    img = load_program("dbg_absmem");
    if (errors.size() != 0) return;
    // The AXI memory the program and the debugger use, the same in both memories
    for (int k = 0; k < 32; k++) begin
      bit [31:0] w = $urandom;
      env.ext_mem.write32(Axi + 4 * k, w);
      for (int b = 0; b < 4; b++) ib_ref_dpi_pkg::ib_ref_mem_write8(Axi + 4 * k + b, w[8*b+:8]);
    end
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
    join_none
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl);
    start_fetch();
    dbg.wait_sync(img, "dbg_sync1", ok);
    if (!ok) return;
    sync1(img);
    dbg.resume_past(img.sym("dbg_sync1"), 1'b0, ctl);
    dbg.wait_sync(img, "dbg_sync2", ok, 20000);
    if (!ok) return;
    sync2();
    dbg.resume_past(img.sym("dbg_sync2"), 1'b0, ctl);
    dbg.wait_sync(img, "dbg_sync3", ok);
    if (!ok) return;
    sync3(img);
    resume_busy(img);
    run_program(max_cycles - 10_000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    note($sformatf("%0d instructions in %0d cycles", env.sb.n_insn, cycle()));
  endtask

endclass : ib_test_dbg_memacc
