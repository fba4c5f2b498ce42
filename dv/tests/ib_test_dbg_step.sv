// ib_test_dbg_step: single step over the APB debug port under a program (+PROG) with the
// reference-model scoreboard checking every record. The core is halted at once after fetch is
// enabled; then up to +STEPS=<n> (default 400) steps: DCTRL.STEP with RESUMEREQ, poll until
// HALTED with RESUMEACK. Each step must add exactly one retirement record (instruction,
// exception or interrupt, any pairing or length), end with CAUSE = step and DPC = that record's
// next PC. STEPIE is chosen at random per step: with 0 interrupts and NMI are held off, with 1
// an interrupt may be the stepped record (its next PC is the handler). Then the program runs to
// its end with exit code 0.
class ib_test_dbg_step extends ib_test_base;

  string       prog;
  int unsigned steps;

  function new(ib_tb_vifs vifs);
    super.new("dbg_step", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "";
    if (!$value$plusargs("STEPS=%d", steps)) steps = 400;
    name       = {"dbg_step_", prog};
    max_cycles = 400_000;  // about 7 times the longest measured run (57,300 cycles, irq_nest, ftl)
  endfunction

  task body();
    ib_dbg_ops              dbg;
    int                     code;
    bit              [31:0] st;
    bit              [31:0] v;
    bit                     ok;
    longint unsigned        n0;
    int unsigned            n_exc = 0;
    int unsigned            n_intr = 0;
    bit              [31:0] ie;
    int unsigned            n_done = 0;
    if (prog == "") begin
      fail("no +PROG given");
      return;
    end
    reset_dut();
    void'(load_program(prog));
    if (errors.size() != 0) return;
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
    join_none
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::HaltReq);
    start_fetch();
    dbg.wait_halted(64, 1'b0, st, ok);
    check(ok, "core did not halt");
    for (int unsigned i = 0; i < steps && ok && errors.size() == 0; i++) begin
      if (env.sb.tohost_seen || env.failure() != "") break;
      n0 = dbg.n_rec;
      ie = ($urandom % 2) ? ib_dbg_ops::StepIe : 32'h0;
      dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::Step | ie | ib_dbg_ops::ResumeReq);
      dbg.wait_halted(64, 1'b1, st, ok);
      if (!ok) begin
        fail($sformatf("step %0d: core did not halt again", i));
        break;
      end
      n_done++;
      check(ib_dbg_ops::cause(st) == ib_dbg_ops::CauseStep, $sformatf(
            "step %0d: DSTATUS %h: cause %0d, step expected", i, st, ib_dbg_ops::cause(st)));
      check(dbg.n_rec == n0 + 1, $sformatf(
            "step %0d: %0d retirement records, 1 expected", i, dbg.n_rec - n0));
      if (dbg.last_rec.kind == ib_pkg::RET_EXC) n_exc++;
      if (dbg.last_rec.kind == ib_pkg::RET_INTR) begin
        n_intr++;
        check(ie != 0, $sformatf("step %0d: interrupt taken with STEPIE = 0", i));
      end
      dbg.rd_ok(ib_dbg_ops::Dpc, v);
      check(v == dbg.last_next_pc, $sformatf(
            "step %0d: DPC %h, next PC of the stepped record %h", i, v, dbg.last_next_pc));
    end
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
    run_program(max_cycles - 10_000, code);
    if (code > 0) fail($sformatf("exit code %0d", code));
    note($sformatf(
         "%0d steps (%0d exceptions, %0d interrupts), %0d instructions in %0d cycles",
         n_done,
         n_exc,
         n_intr,
         env.sb.n_insn,
         cycle()
         ));
  endtask

endclass : ib_test_dbg_step
