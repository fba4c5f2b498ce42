// ib_test_dbg_abs_lat: abstract commands at halts of a running program (+PROG), with the
// reference-model scoreboard checking every retired instruction; every change a command makes
// is undone before the resume, so the program must end with exit code 0. Measures the latency
// of each command kind in core cycles (ABSSTATUS.BUSY high, from the probe) and reports it.
// Checks, against values the test itself chose: a GPR (x1, x2, x5, x31; x1 and x2 are the ones
// the command sequences borrow) and mscratch read back what was written; x0 reads 0 after a
// write; the dpc command reads DPC; the first ITCM word reads as the loaded image has it; a DTCM word, its bytes (POSTINC: ABSADDR advances by the
// size) and its upper halfword read back a written word, a byte write changes one byte.
// A peripheral-port word reads back what was written. Errors: a misaligned or unmapped memory
// read and a read of a CSR that does not exist are ERR 3 and leave ABSADDR, mepc and mcause
// unchanged; a read in the peripheral model's error window is ERR 4 (ABSADDR unchanged); a
// write to a read-only CSR is ERR 3; a command while ERR is set is ignored; TYPE 2 is ERR 5; a
// command while running is ERR 1. At the second halt a resume requested during a 240-cycle
// peripheral read waits for it, and a write to ABSDATA0 meanwhile is ignored with ERR 2.
class ib_test_dbg_abs_lat extends ib_test_base;

  // Abstract-command registers and fields (run-control debug chapter, Abstract commands)
  localparam bit [11:0] AbsCmd = 12'h010;
  localparam bit [11:0] AbsData0 = 12'h014;
  localparam bit [11:0] AbsAddr = 12'h018;
  localparam bit [11:0] AbsStatus = 12'h01C;
  localparam bit [31:0] TypeMem = 32'h1 << 28;
  localparam bit [31:0] PostInc = 32'h1 << 19;
  localparam int unsigned SizeLsb = 17;
  localparam bit [31:0] Write = 32'h1 << 16;
  localparam bit [15:0] Gpr0 = 16'h1000;
  localparam bit [15:0] CsrDpc = 16'h07B1;
  localparam bit [15:0] CsrMscratch = 16'h0340;
  localparam bit [15:0] CsrMepc = 16'h0341;
  localparam bit [15:0] CsrMcause = 16'h0342;
  localparam bit [15:0] CsrMvendorid = 16'h0F11;
  localparam bit [15:0] CsrAbsent = 16'h05C0;  // no CSR at this number
  localparam bit [2:0] ErrNone = 3'd0;
  localparam bit [2:0] ErrRunning = 3'd1;
  localparam bit [2:0] ErrBusy = 3'd2;
  localparam bit [2:0] ErrExc = 3'd3;
  localparam bit [2:0] ErrBus = 3'd4;
  localparam bit [2:0] ErrUnsupp = 3'd5;
  // Unmapped: between the core-local page and the peripheral port (memory map)
  localparam bit [31:0] Unmapped = 32'h3000_0000;
  // Peripheral port: a register of the model, and its error window (peripheral agent)
  localparam bit [31:0] Periph = 32'h4000_0100;
  localparam bit [31:0] PeriphErr = 32'h4f00_0000;

  string prog;
  ib_dbg_ops dbg;
  string kind;  // kind of the command running, for the latency monitor
  int unsigned lat[string][$];
  bit [31:0] periph_val;  // the value written into the peripheral register Periph
  ib_mem_image img;  // the program

  function new(ib_tb_vifs vifs);
    super.new("dbg_abs_lat", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "";
    name       = {"dbg_abs_lat_", prog};
    max_cycles = 2_000_000;
  endfunction

  static function bit [31:0] cmd_reg(bit wr, bit [15:0] regno);
    return (wr ? Write : 32'h0) | 32'(regno);
  endfunction

  static function bit [31:0] cmd_mem(bit wr, bit [1:0] size, bit postinc);
    return TypeMem | (postinc ? PostInc : 32'h0) | (32'(size) << SizeLsb) | (wr ? Write : 32'h0);
  endfunction

  // Core cycles with BUSY high, per command kind.
  task busy_monitor();
    bit              prev = 1'b0;
    longint unsigned t0 = 0;
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.dbg_abs_busy === 1'b1 && !prev) t0 = vifs.probe.cycle;
      if (vifs.probe.dbg_abs_busy !== 1'b1 && prev)
        lat[kind].push_back(int'(vifs.probe.cycle - t0));
      prev = vifs.probe.dbg_abs_busy === 1'b1;
    end
  endtask

  // Writes ABSCMD and polls ABSSTATUS until BUSY is 0; returns ERR.
  task run_cmd(string k, bit [31:0] c, output bit [2:0] err);
    bit [31:0] st;
    kind = k;
    dbg.wr_ok(AbsCmd, c);
    for (int i = 0; i < 100; i++) begin
      dbg.rd_ok(AbsStatus, st);
      if (!st[0]) break;
    end
    check(!st[0], $sformatf("command %h still busy after 100 ABSSTATUS reads", c));
    err = st[10:8];
  endtask

  task run_ok(string k, bit [31:0] c);
    bit [2:0] err;
    run_cmd(k, c, err);
    check(err == ErrNone, $sformatf("command %h: ERR %0d", c, err));
  endtask

  task expect_err(string k, bit [31:0] c, bit [2:0] exp);
    bit [2:0] err;
    run_cmd(k, c, err);
    check(err == exp, $sformatf("command %h: ERR %0d, expected %0d", c, err, exp));
    dbg.wr_ok(AbsStatus, 32'h7 << 8);
  endtask

  task reg_rd(bit [15:0] regno, output bit [31:0] v);
    run_ok(regno >= Gpr0 ? "gpr_rd" : "csr_rd", cmd_reg(1'b0, regno));
    dbg.rd_ok(AbsData0, v);
  endtask

  task reg_wr(bit [15:0] regno, bit [31:0] v);
    dbg.wr_ok(AbsData0, v);
    run_ok(regno >= Gpr0 ? "gpr_wr" : "csr_wr", cmd_reg(1'b1, regno));
  endtask

  // A memory read at ABSADDR as it stands.
  task mem_rd_next(bit [1:0] size, bit postinc, output bit [31:0] v, input string k = "mem_rd");
    run_ok(k, cmd_mem(1'b0, size, postinc));
    dbg.rd_ok(AbsData0, v);
  endtask

  task mem_rd(bit [31:0] a, bit [1:0] size, output bit [31:0] v, input string k = "mem_rd");
    dbg.wr_ok(AbsAddr, a);
    mem_rd_next(size, 1'b0, v, k);
  endtask

  task mem_wr(bit [31:0] a, bit [1:0] size, bit [31:0] v, string k = "mem_wr");
    dbg.wr_ok(AbsAddr, a);
    dbg.wr_ok(AbsData0, v);
    run_ok(k, cmd_mem(1'b1, size, 1'b0));
  endtask

  // A register's value survives a write and restore; the written value reads back.
  task reg_roundtrip(bit [15:0] regno);
    bit [31:0] orig;
    bit [31:0] r = $urandom;
    bit [31:0] v;
    reg_rd(regno, orig);
    reg_wr(regno, r);
    reg_rd(regno, v);
    check(v == r, $sformatf("register %h reads %h after writing %h", regno, v, r));
    reg_wr(regno, orig);
    reg_rd(regno, v);
    check(v == orig, $sformatf("register %h reads %h after restoring %h", regno, v, orig));
  endtask

  task debug_visit();
    bit [31:0] v;
    bit [31:0] dpc;
    bit [31:0] orig;
    bit [31:0] r;
    bit [31:0] a;
    bit [31:0] mepc;
    bit [31:0] mcause;
    bit [31:0] x5;
    bit [ 2:0] err;
    bit [15:0] gprs   [4] = '{16'd1, 16'd2, 16'd5, 16'd31};
    // dpc
    dbg.rd_ok(ib_dbg_ops::Dpc, dpc);
    run_ok("dpc_rd", cmd_reg(1'b0, CsrDpc));
    dbg.rd_ok(AbsData0, v);
    check(v == dpc, $sformatf("dpc command reads %h, DPC %h", v, dpc));
    // GPRs and a CSR
    foreach (gprs[i]) reg_roundtrip(Gpr0 + gprs[i]);
    reg_wr(Gpr0, 32'hdead_beef);
    reg_rd(Gpr0, v);
    check(v == 0, $sformatf("x0 reads %h", v));
    reg_roundtrip(CsrMscratch);
    // ITCM: the program's first word, as loaded
    mem_rd(env.cfg.ItcmBase, 2'd2, v, "mem_rd_itcm");
    check(
        v == img.read32(env.cfg.ItcmBase), $sformatf(
        "ITCM word %h reads %h, the image has %h", env.cfg.ItcmBase, v, img.read32(env.cfg.ItcmBase)
        ));
    // DTCM: word, bytes with POSTINC, upper halfword, byte write
    a = env.cfg.DtcmBase + env.cfg.DtcmBytes - 32'h100;
    r = $urandom;
    mem_rd(a, 2'd2, orig);
    mem_wr(a, 2'd2, r);
    mem_rd(a, 2'd2, v);
    check(v == r, $sformatf("DTCM %h reads %h after writing %h", a, v, r));
    dbg.wr_ok(AbsAddr, a);
    for (int b = 0; b < 4; b++) begin
      mem_rd_next(2'd0, 1'b1, v);
      check(v == 32'(r[8*b+:8]), $sformatf("byte %0d of %h reads %h", b, r, v));
    end
    dbg.rd_ok(AbsAddr, v);
    check(v == a + 4, $sformatf("ABSADDR %h after four byte reads from %h", v, a));
    mem_rd(a + 2, 2'd1, v);
    check(v == 32'(r[31:16]), $sformatf("upper halfword of %h reads %h", r, v));
    mem_wr(a + 1, 2'd0, 32'h5a);
    mem_rd(a, 2'd2, v);
    check(v == {r[31:16], 8'h5a, r[7:0]}, $sformatf("word %h after a byte write of 5a", v));
    mem_wr(a, 2'd2, orig);
    // AXI memory (D-cache or uncached path): latency only
    dbg.wr_ok(AbsAddr, 32'h8000_1000);
    run_ok("mem_rd_axi", cmd_mem(1'b0, 2'd2, 1'b0));
    // Peripheral port: a word round trip; a read in the model's error window is ERR 4
    r = $urandom;
    mem_wr(Periph, 2'd2, r, "mem_wr_periph");
    periph_val = r;
    mem_rd(Periph, 2'd2, v, "mem_rd_periph");
    check(v == r, $sformatf("peripheral word %h reads %h after writing %h", Periph, v, r));
    dbg.wr_ok(AbsAddr, PeriphErr);
    expect_err("mem_bus_err", cmd_mem(1'b0, 2'd2, 1'b1), ErrBus);
    dbg.rd_ok(AbsAddr, v);
    check(v == PeriphErr, $sformatf("ABSADDR %h after a bus error at %h", v, PeriphErr));
    // Errors leave ABSADDR, mepc and mcause as they were
    reg_rd(CsrMepc, mepc);
    reg_rd(CsrMcause, mcause);
    dbg.wr_ok(AbsAddr, a + 2);
    expect_err("mem_err", cmd_mem(1'b0, 2'd2, 1'b1), ErrExc);
    dbg.rd_ok(AbsAddr, v);
    check(v == a + 2, $sformatf("ABSADDR %h after a misaligned read at %h", v, a + 2));
    dbg.wr_ok(AbsAddr, Unmapped);
    expect_err("mem_err", cmd_mem(1'b0, 2'd2, 1'b1), ErrExc);
    dbg.rd_ok(AbsAddr, v);
    check(v == Unmapped, $sformatf("ABSADDR %h after an unmapped read", v));
    expect_err("csr_err", cmd_reg(1'b0, CsrAbsent), ErrExc);
    expect_err("csr_err", cmd_reg(1'b1, CsrMvendorid), ErrExc);
    reg_rd(CsrMepc, v);
    check(v == mepc, $sformatf("mepc %h after errors, was %h", v, mepc));
    reg_rd(CsrMcause, v);
    check(v == mcause, $sformatf("mcause %h after errors, was %h", v, mcause));
    // A command while ERR is set is ignored
    reg_rd(Gpr0 + 5, x5);
    run_cmd("unsupp", 32'h2 << 28, err);
    check(err == ErrUnsupp, $sformatf("TYPE 2: ERR %0d, expected 5", err));
    dbg.wr_ok(AbsData0, ~x5);
    run_cmd("ignored", cmd_reg(1'b1, Gpr0 + 5), err);
    check(err == ErrUnsupp, $sformatf("ERR %0d, the first error (5) expected", err));
    dbg.wr_ok(AbsStatus, 32'h7 << 8);
    reg_rd(Gpr0 + 5, v);
    check(v == x5, $sformatf("x5 %h changed to %h by an ignored command", x5, v));
  endtask

  // A resume requested while a slow peripheral read runs waits for it; a write to ABSDATA0 while
  // busy is ignored with ERR 2, and the command completes normally.
  task resume_during_command();
    bit [31:0] st;
    bit [31:0] v;
    env.periph.cfg.lat_q.push_back(240);
    dbg.wr_ok(AbsAddr, Periph);
    kind = "mem_rd_periph_slow";
    dbg.wr_ok(AbsCmd, cmd_mem(1'b0, 2'd2, 1'b0));
    dbg.wr_ok(AbsData0, ~periph_val);
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
    dbg.rd_ok(ib_dbg_ops::Dstatus, st);
    check(st[ib_dbg_ops::StHalted], $sformatf("DSTATUS %h: resumed while a command ran", st));
    dbg.rd_ok(AbsStatus, v);
    check(v[0], $sformatf("ABSSTATUS %h: BUSY low during a 240-cycle peripheral read", v));
    for (int i = 0; i < 100 && v[0]; i++) dbg.rd_ok(AbsStatus, v);
    check(!v[0] && v[10:8] == ErrBusy, $sformatf("ABSSTATUS %h, ERR 2 expected", v));
    dbg.rd_ok(AbsData0, v);
    check(v == periph_val, $sformatf("slow peripheral read %h, expected %h", v, periph_val));
    dbg.wr_ok(AbsStatus, 32'h7 << 8);
    for (int i = 0; i < 20; i++) begin
      dbg.rd_ok(ib_dbg_ops::Dstatus, st);
      if (!st[ib_dbg_ops::StHalted]) break;
    end
    check(!st[ib_dbg_ops::StHalted] && st[ib_dbg_ops::StResumeAck], $sformatf(
          "DSTATUS %h: no resume after the command", st));
  endtask

  task body();
    int        code;
    int        halts = 0;
    bit        done = 1'b0;
    bit [31:0] st;
    bit        ok;
    if (prog == "") begin
      fail("no +PROG given");
      return;
    end
    reset_dut();
    img = load_program(prog);
    if (errors.size() != 0) return;
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
      busy_monitor();
    join_none
    fork
      begin
        run_program(max_cycles - 10_000, code);
        done = 1'b1;
      end
      begin
        while (!done && halts < 3 && errors.size() == 0 && env.failure() == "") begin
          clks(200 + $urandom % 400);
          if (done || env.sb.tohost_seen) break;
          if (halts == 1) expect_err("running", cmd_reg(1'b0, Gpr0 + 1), ErrRunning);
          dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::HaltReq);
          dbg.wait_halted(64, 1'b0, st, ok);
          if (!ok) begin
            fail("core did not halt within 64 DSTATUS reads");
            break;
          end
          halts++;
          debug_visit();
          if (halts == 2) resume_during_command();
          else dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
        end
      end
    join
    if (code > 0) fail($sformatf("exit code %0d", code));
    check(halts >= 2, $sformatf("only %0d halts before the program ended", halts));
    foreach (lat[k]) note(dbg.lat_summary({"abstract command ", k}, lat[k]));
  endtask

endclass : ib_test_dbg_abs_lat
