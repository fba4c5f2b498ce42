// ib_test_dbg_ebreak: EBREAK into debug mode (DCTRL.EBREAKM) under the traps program with the
// reference-model scoreboard. The program has an EBREAK at symbol bp32 and a C.EBREAK at bp16,
// each expected by the program to raise a breakpoint exception. With EBREAKM set the core must
// halt at bp32 with CAUSE = EBREAK, DPC = bp32 (EBREAK or C.EBREAK there) and no
// retirement record; a step with EBREAKM clear then executes it as the breakpoint exception
// (one exception record, cause 3, DPC = its next PC, the handler); with EBREAKM set again the
// core halts at bp16; with EBREAKM clear it resumes and the program must end
// with exit code 0.
class ib_test_dbg_ebreak extends ib_test_base;

  function new(ib_tb_vifs vifs);
    super.new("dbg_ebreak", vifs);
    max_cycles = 1_000_000;
  endfunction

  task halt_at(ib_dbg_ops dbg, string sym_name, bit [31:0] addr, bit [31:0] st);
    bit [31:0] v;
    check(ib_dbg_ops::cause(st) == ib_dbg_ops::CauseEbreak, $sformatf(
          "%s: DSTATUS %h: cause %0d, EBREAK expected", sym_name, st, ib_dbg_ops::cause(st)));
    check(st[ib_dbg_ops::StPrvLsb+:2] == 2'b11, $sformatf("%s: DSTATUS %h: PRV not M", sym_name, st
          ));
    dbg.rd_ok(ib_dbg_ops::Dpc, v);
    check(v == addr, $sformatf("%s: DPC %h, expected %h", sym_name, v, addr));
    check(dbg.last_next_pc == addr, $sformatf(
          "%s: last record's next PC %h: the EBREAK retired", sym_name, dbg.last_next_pc));
  endtask

  task body();
    ib_dbg_ops              dbg;
    ib_mem_image            img;
    int                     code;
    bit              [31:0] st;
    bit              [31:0] v;
    bit                     ok;
    bit              [31:0] bp32;
    bit              [31:0] bp16;
    longint unsigned        n0;
    reset_dut();
    img = load_program("traps");
    if (errors.size() != 0) return;
    if (!img.has_sym("bp32") || !img.has_sym("bp16")) begin
      fail("traps: symbols bp32 and bp16 not found");
      return;
    end
    bp32 = img.sym("bp32");
    bp16 = img.sym("bp16");
    check(ib_dbg_ops::is_ebreak(img, bp32), $sformatf("no EBREAK at bp32 %h", bp32));
    check(ib_dbg_ops::is_ebreak(img, bp16), $sformatf("no EBREAK at bp16 %h", bp16));
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
    join_none
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::EbreakM);
    start_fetch();
    // First EBREAK
    dbg.wait_halted(5000, 1'b0, st, ok);
    if (!ok) begin
      fail("no halt at the EBREAK");
      return;
    end
    halt_at(dbg, "bp32", bp32, st);
    // Step it with EBREAKM clear: the breakpoint exception
    n0 = dbg.n_rec;
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::Step | ib_dbg_ops::ResumeReq);
    dbg.wait_halted(64, 1'b1, st, ok);
    check(ok, "step of the EBREAK did not halt");
    check(ib_dbg_ops::cause(st) == ib_dbg_ops::CauseStep, $sformatf(
          "step: DSTATUS %h: cause %0d, step expected", st, ib_dbg_ops::cause(st)));
    check(dbg.n_rec == n0 + 1, $sformatf("step: %0d records", dbg.n_rec - n0));
    check(
        dbg.last_rec.kind == ib_pkg::RET_EXC && dbg.last_rec.cause == 32'd3 &&
            dbg.last_rec.pc == bp32,
        $sformatf(
        "step: record kind %0d cause %0d pc %h, breakpoint exception at bp32 expected",
        dbg.last_rec.kind,
        dbg.last_rec.cause,
        dbg.last_rec.pc
        ));
    dbg.rd_ok(ib_dbg_ops::Dpc, v);
    check(v == dbg.last_next_pc, $sformatf("step: DPC %h, handler %h", v, dbg.last_next_pc));
    // Run to the C.EBREAK with EBREAKM set
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::EbreakM | ib_dbg_ops::ResumeReq);
    dbg.wait_halted(5000, 1'b1, st, ok);
    if (!ok) begin
      fail("no halt at the C.EBREAK");
      return;
    end
    halt_at(dbg, "bp16", bp16, st);
    // Clear EBREAKM and run to the end: the C.EBREAK raises its exception
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
    run_program(max_cycles - 10_000, code);
    if (code > 0) fail($sformatf("exit code %0d", code));
    check(dbg.n_halts == 3, $sformatf("%0d halts, 3 expected", dbg.n_halts));
    note($sformatf(
         "%0d instructions, %0d exceptions in %0d cycles", env.sb.n_insn, env.sb.n_exc, cycle()));
  endtask

endclass : ib_test_dbg_ebreak
