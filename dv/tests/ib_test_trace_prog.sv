// ib_test_trace_prog: a bare-metal program (+PROG=<name>) under the reference-model scoreboard
// with the instruction trace in stop-when-full mode: each time the buffer is full it is read
// over APB, decoded with the program image and compared instruction by instruction with the
// retirement stream, cleared and re-enabled; once per program the buffer is also read and
// checked while tracing. TRSYNC.PERIOD 16 (periodic SYNC packets in every window). The last
// window after the program ends (EN cleared, BUSY 0). Reports the trace bandwidth of the
// windows (bits per decoded instruction). With the code in AXI memory (axi-trace_prog)
// ib_test_base's instruction-fetch region check runs (region_check).
class ib_test_trace_prog extends ib_test_trace_base;

  string prog;

  function new(ib_tb_vifs vifs);
    super.new("trace_prog", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "";
    name         = {"trace_prog_", prog};
    max_cycles   = 6_000_000;
    region_check = 1'b1;
  endfunction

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
    tr.ops.cfg.period         = 16;
    trace_run(img, max_cycles - 200_000, code);
    if (code > 0) fail($sformatf("exit code %0d", code));
    note(tr.report());
    note($sformatf("%0d instructions in %0d cycles", env.sb.n_insn, cycle()));
  endtask

endclass : ib_test_trace_prog
