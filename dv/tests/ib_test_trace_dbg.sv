// ib_test_trace_dbg: debug halts and single steps under the instruction trace. A program
// (+PROG) runs under the reference-model scoreboard with tracing in stop-when-full mode
// (ib_trace_checker); beside it: halt requests at random times (HALTREQ, DSTATUS polled until
// HALTED, held 0 to 300 cycles, RESUMEREQ), and after the fourth halt a run of 12 single steps
// (STEP with RESUMEREQ, polled until HALTED with RESUMEACK; STEPIE 0). The trace must show a
// HALT (cause halt request or step, PC = DPC) and a RESUME for each, a step as RESUME, SYNC, the
// stepped record, HALT; the decoded stream is compared with the retirement stream, halts and
// resumes included. At least three halts and the steps must have been made.
class ib_test_trace_dbg extends ib_test_trace_base;

  string       prog;
  int unsigned n_halts;
  int unsigned n_steps;

  function new(ib_tb_vifs vifs);
    super.new("trace_dbg", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "";
    name       = {"trace_dbg_", prog};
    max_cycles = 3_000_000;
  endfunction

  task during_run();
    bit [31:0] st;
    bit        ok;
    while (!tr.stop_req && errors.size() == 0 && env.failure() == "") begin
      clks(n_halts < 6 ? 100 + $urandom % 400 : 500 + $urandom % 2000);
      if (tr.stop_req || env.sb.tohost_seen) break;
      dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::HaltReq);
      dbg.wait_halted(64, 1'b0, st, ok);
      if (!ok) begin
        fail("core did not halt within 64 DSTATUS reads");
        break;
      end
      n_halts++;
      if (n_halts == 4) begin
        for (int unsigned i = 0; i < 12 && ok; i++) begin
          dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::Step | ib_dbg_ops::ResumeReq);
          dbg.wait_halted(64, 1'b1, st, ok);
          check(ok, $sformatf("step %0d: core did not halt again", i));
          check(ib_dbg_ops::cause(st) == ib_dbg_ops::CauseStep, $sformatf(
                "step %0d: DSTATUS %h", i, st));
          n_steps++;
        end
      end
      clks($urandom % 300);
      dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
    end
  endtask

  task body();
    ib_mem_image img;
    int          code;
    if (prog == "") begin
      fail("no +PROG given");
      return;
    end
    reset_dut();
    img = load_program(prog);
    if (errors.size() != 0) return;
    trace_objects();
    tr.ops.cfg.stop_when_full = 1'b1;
    tr.ops.cfg.period         = 32;
    trace_run(img, max_cycles - 200_000, code);
    if (code > 0) fail($sformatf("exit code %0d", code));
    check(n_halts >= 3, $sformatf("only %0d halts", n_halts));
    check(n_steps == 12, $sformatf("%0d steps made", n_steps));
    check(env.trace_mon.n_halts >= n_halts + n_steps, $sformatf(
          "%0d halts seen by the trace monitor", env.trace_mon.n_halts));
    note($sformatf("%0d halts, %0d steps", n_halts, n_steps));
    note(tr.report());
  endtask

endclass : ib_test_trace_dbg
