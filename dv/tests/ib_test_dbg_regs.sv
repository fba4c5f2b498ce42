// ib_test_dbg_regs: the debug port's register map, errors and resets (run-control debug
// chapter), then halt-on-reset under a program (+PROG) with the reference-model scoreboard.
// Checks: DID; DSTATUS after reset (RUNNING, HAVERESET) and ACKHAVERESET; PSLVERR with read
// data 0 for unmapped offsets (reads and writes), writes to DSTATUS and DID, partial-strobe
// writes and DPC writes while running, none of which changes DCTRL; the DCTRL control bits
// read back; during a long core reset every access answers PSLVERR within the driver's bound
// and an access that starts as the core reset asserts completes; DCTRL survives the core
// reset and HAVERESET is set again. Halt-on-reset: with HALTRESET set a core reset halts the
// core before its first instruction (CAUSE = halt-on-reset, DPC = boot address, no record for
// hundreds of cycles); then it resumes and the program must end with exit code 0.
class ib_test_dbg_regs extends ib_test_base;

  string prog;

  function new(ib_tb_vifs vifs);
    super.new("dbg_regs", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "";
    name       = {"dbg_regs_", prog};
    max_cycles = 100_000;  // about 14 times the measured run (7,200 cycles, ftl and channel)
  endfunction

  task body();
    ib_dbg_ops          dbg;
    ib_mem_image        img;
    int                 code;
    bit          [31:0] st;
    bit          [31:0] v;
    bit                 err;
    bit                 ok;
    bit          [11:0] a;
    bit          [31:0] ctl;
    bit          [31:0] unused;
    bit          [11:0] unmapped[$];
    if (prog == "") begin
      fail("no +PROG given");
      return;
    end
    reset_dut();
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
    join_none
    // Identification and status after reset
    dbg.rd_ok(ib_dbg_ops::Did, v);
    check(v == ib_dbg_ops::DidValue, $sformatf("DID %h", v));
    dbg.rd_ok(ib_dbg_ops::Dstatus, st);
    check(st[ib_dbg_ops::StRunning] && !st[ib_dbg_ops::StHalted] && st[ib_dbg_ops::StHaveReset],
          $sformatf("DSTATUS after reset %h", st));
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::AckHaveReset);
    dbg.rd_ok(ib_dbg_ops::Dstatus, st);
    check(!st[ib_dbg_ops::StHaveReset], $sformatf("DSTATUS after ACKHAVERESET %h", st));
    // Control bits read back
    ctl = ib_dbg_ops::Step | ib_dbg_ops::StepIe | ib_dbg_ops::StopCount | ib_dbg_ops::EbreakU;
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl | 32'hffff_fc80);
    dbg.rd_ok(ib_dbg_ops::Dctrl, v);
    check(v == ctl, $sformatf("DCTRL %h, expected %h (reserved bits read 0)", v, ctl));
    // Errors
    // Unmapped: 0x020-0x03C and 0x060 up (abstract commands at 0x010, triggers at 0x040),
    // except the trace registers.
    for (int i = 0; i < 8; i++) unmapped.push_back(12'h020 + 12'(4 * i));
    for (int i = 0; i < 4; i++) unmapped.push_back(12'h060 + 12'(4 * i));
    // 0x100-0x12C: the trace registers (instruction trace chapter); 0x130-0x13C unmapped.
    for (int i = 0; i < 16; i++) begin
      a = 12'h070 + ((12'($urandom) % 12'hf90) & 12'hffc);
      unmapped.push_back((a >= 12'h100 && a < 12'h130) ? a + 12'h040 : a);
    end
    for (int i = 0; i < 4; i++) unmapped.push_back(12'h130 + 12'(4 * i));
    unmapped.push_back(12'hffc);
    foreach (unmapped[i]) begin
      a = unmapped[i];
      dbg.rd(a, v, err);
      check(err && v == 0, $sformatf("read of unmapped %h: err %0b data %h", a, err, v));
      dbg.wr(a, $urandom, err);
      check(err, $sformatf("write of unmapped %h: no PSLVERR", a));
    end
    dbg.wr(ib_dbg_ops::Dstatus, 32'hffff_ffff, err);
    check(err, "write of DSTATUS: no PSLVERR");
    dbg.wr(ib_dbg_ops::Did, 32'h0, err);
    check(err, "write of DID: no PSLVERR");
    dbg.access(1'b1, ib_dbg_ops::Dctrl, 32'h0, 4'b0001, unused, err);
    check(err, "partial-strobe write of DCTRL: no PSLVERR");
    dbg.wr(ib_dbg_ops::Dpc, 32'h1000, err);
    check(err, "DPC write while running: no PSLVERR");
    dbg.rd_ok(ib_dbg_ops::Dctrl, v);
    check(v == ctl, $sformatf("DCTRL %h after refused writes, expected %h", v, ctl));
    dbg.rd_ok(ib_dbg_ops::Dstatus, st);
    check(!st[ib_dbg_ops::StHalted], $sformatf("DSTATUS %h: halted by a refused write", st));
    // A long core reset: every access answers PSLVERR; DCTRL survives it
    ctl = ib_dbg_ops::StopCount | ib_dbg_ops::EbreakU;
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl);
    fork
      vifs.core_cr.pulse_reset(600);
      begin
        // An access that starts with the reset completes (answered before or after it).
        dbg.rd(ib_dbg_ops::Dctrl, v, err);
        vifs.dbg_cr.wait_clks(4);
        for (int i = 0; i < 8; i++) begin
          case (i % 3)
            0:       dbg.rd(ib_dbg_ops::Dstatus, v, err);
            1:       dbg.rd(ib_dbg_ops::Did, v, err);
            default: dbg.wr(ib_dbg_ops::Dctrl, ib_dbg_ops::HaltReq, err);
          endcase
          check(vifs.core_cr.rst_n === 1'b0, "core reset ended before the in-reset accesses");
          check(err && v == 0, $sformatf("access %0d in core reset: err %0b data %h", i, err, v));
        end
      end
    join
    dbg.settle();
    dbg.rd_ok(ib_dbg_ops::Dctrl, v);
    check(v == ctl, $sformatf("DCTRL %h after the core reset, expected %h", v, ctl));
    dbg.rd_ok(ib_dbg_ops::Dstatus, st);
    check(st[ib_dbg_ops::StHaveReset] && st[ib_dbg_ops::StRunning] && ib_dbg_ops::cause(st) == 3'd0,
          $sformatf("DSTATUS after the core reset %h", st));
    // Halt-on-reset under the program
    img = load_program(prog);
    if (errors.size() != 0) return;
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::HaltReset | ib_dbg_ops::AckHaveReset);
    vifs.core_cr.pulse_reset(16);
    dbg.settle();
    start_fetch();
    dbg.wait_halted(64, 1'b0, st, ok);
    check(ok, "no halt after the core reset with HALTRESET");
    check(ib_dbg_ops::cause(st
          ) == ib_dbg_ops::CauseResetHalt && st[ib_dbg_ops::StHaveReset] &&
              !st[ib_dbg_ops::StRunning],
          $sformatf("DSTATUS after the reset halt %h", st));
    dbg.rd_ok(ib_dbg_ops::Dpc, v);
    check(v == img.sym("_start"), $sformatf("DPC %h, boot address %h", v, img.sym("_start")));
    clks(500);
    check(dbg.n_rec == 0, $sformatf("%0d records before the resume", dbg.n_rec));
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::AckHaveReset | ib_dbg_ops::ResumeReq);
    run_program(max_cycles - 10_000, code);
    if (code > 0) fail($sformatf("exit code %0d", code));
    dbg.rd_ok(ib_dbg_ops::Dstatus, st);
    check(st[ib_dbg_ops::StRunning] && !st[ib_dbg_ops::StHaveReset], $sformatf(
          "DSTATUS at the end %h", st));
    note(dbg.lat_summary("resume", dbg.resume_lat));
  endtask

endclass : ib_test_dbg_regs
