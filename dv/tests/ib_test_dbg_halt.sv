// ib_test_dbg_halt: halt and resume over the APB debug port (100 MHz debug clock against the
// 425 MHz core) under a running program (+PROG) with the reference-model scoreboard checking
// every retired instruction. Repeatedly, at random times (the first eight 0 to 29 cycles after
// the previous resume, then 100 to 1600): HALTREQ, poll DSTATUS until HALTED; checks CAUSE =
// halt request, RUNNING = 0, HALTREQ no longer pending, DPC = the next PC of the last
// retirement record, no record while halted (the model sees nothing, and then the program
// continue at DPC); after the eighth halt, half of the halts last 200 to 1000 cycles; then
// RESUMEREQ and RESUMEACK. The program must end with exit code 0 after at least three halts.
// Reports the halt and resume latencies.
class ib_test_dbg_halt extends ib_test_base;

  string prog;

  function new(ib_tb_vifs vifs);
    super.new("dbg_halt", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "";
    name       = {"dbg_halt_", prog};
    max_cycles = 3_000_000;
  endfunction

  task body();
    ib_dbg_ops dbg;
    int        code;
    int        halts = 0;
    bit        done = 1'b0;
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
    fork
      begin
        run_program(max_cycles - 10_000, code);
        done = 1'b1;
      end
      begin
        bit              [31:0] st;
        bit              [31:0] v;
        bit                     ok;
        longint unsigned        n0;
        while (!done && errors.size() == 0 && env.failure() == "") begin
          // The first halts come quickly (short programs, halts near the first device
          // accesses), the later ones further apart.
          clks(halts < 8 ? $urandom % 30 : 100 + $urandom % 1500);
          if (done || env.sb.tohost_seen) break;
          dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::HaltReq);
          dbg.wait_halted(64, 1'b0, st, ok);
          if (!ok) begin
            fail("core did not halt within 64 DSTATUS reads");
            break;
          end
          halts++;
          check(ib_dbg_ops::cause(st) == ib_dbg_ops::CauseHaltReq, $sformatf(
                "DSTATUS %h: cause %0d, halt request expected", st, ib_dbg_ops::cause(st)));
          check(!st[ib_dbg_ops::StRunning], $sformatf("DSTATUS %h: RUNNING while halted", st));
          dbg.rd_ok(ib_dbg_ops::Dctrl, v);
          check(!v[0], $sformatf("DCTRL %h: HALTREQ still pending after the halt", v));
          dbg.rd_ok(ib_dbg_ops::Dpc, v);
          // Before the first retirement the resume PC is the boot address.
          check(v == (dbg.n_rec == 0 ? vifs.probe.boot_addr : dbg.last_next_pc), $sformatf(
                "DPC %h, next PC of the last retired record %h", v, dbg.last_next_pc));
          n0 = dbg.n_rec;
          if (halts > 8 && $urandom % 2) clks(200 + $urandom % 800);
          check(dbg.n_rec == n0, "instructions retired while halted");
          dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
          dbg.rd_ok(ib_dbg_ops::Dstatus, st);
          check(st[ib_dbg_ops::StResumeAck], $sformatf("DSTATUS %h: no RESUMEACK", st));
        end
      end
    join
    if (code > 0) fail($sformatf("exit code %0d", code));
    check(halts >= 3, $sformatf("only %0d halts before the program ended", halts));
    note($sformatf("%0d halts, %0d instructions in %0d cycles", halts, env.sb.n_insn, cycle()));
    note(dbg.lat_summary("halt", dbg.halt_lat));
    note(dbg.lat_summary("resume", dbg.resume_lat));
  endtask

endclass : ib_test_dbg_halt
