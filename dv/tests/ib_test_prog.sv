// ib_test_prog: runs one bare-metal program from dv/tests/cases (+PROG=<name>), loaded into the
// TCMs by backdoor, under the reference-model scoreboard; the program's exit code (tohost) must
// be 0. +TRACE=<file> writes the retirement trace for the ISA-simulator comparison. The
// peripheral-port agent answers with random late responses (+PERIPH_LATE=<percent>). With the
// code in AXI memory (axi-prog) ib_test_base's instruction-fetch region check runs
// (region_check).
class ib_test_prog extends ib_test_base;

  string prog;

  function new(ib_tb_vifs vifs);
    super.new("prog", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "";
    name         = {"prog_", prog};
    max_cycles   = 2_000_000;
    region_check = 1'b1;
  endfunction

  function void configure();
    int unsigned late;
    if ($value$plusargs("PERIPH_LATE=%d", late)) env.periph.cfg.late_pct = late;
  endfunction

  task body();
    string trace;
    int    code;
    if (prog == "") begin
      fail("no +PROG given");
      return;
    end
    if ($value$plusargs("TRACE=%s", trace)) env.sb.open_trace(trace);
    reset_dut();
    void'(load_program(prog));
    if (errors.size() != 0) return;
    run_program(max_cycles - 1000, code);
    env.sb.drain_fp(200);  // the completion records of the last FP ops into the trace
    env.sb.close_trace();
    if (code > 0) fail($sformatf("exit code %0d", code));
    note($sformatf(
         "%0d instructions, %0d dual-issue cycles, %0d exceptions in %0d cycles",
         env.sb.n_insn,
         env.sb.n_dual,
         env.sb.n_exc,
         cycle()
         ));
  endtask

endclass : ib_test_prog
