// ib_test_trace_ovf: overflow of the trace unit's input FIFO. The program trace_mix (+PROG) runs
// with TRSYNC.PERIOD 1 (every packet makes the next traced record write a SYNC), so its loop of
// back-to-back indirect jumps (ovf_a, ovf_b) writes more than one word per cycle and fills the
// FIFO: records are dropped, OVERFLOW packets are written and the stream resynchronizes at the
// next SYNC. Two runs: stop-when-full (windows read whenever the buffer stops) and circular
// (the wrapped buffer decoded from TRWPTR). In each the decoded stream must match the
// retirement stream between overflows and align again after each (ib_trace_checker);
// TRSTATUS.OVF must be set and at least one OVERFLOW packet decoded with events matched after
// it.
class ib_test_trace_ovf extends ib_test_trace_base;

  string prog;

  function new(ib_tb_vifs vifs);
    super.new("trace_ovf", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "trace_mix";
    name       = {"trace_ovf_", prog};
    max_cycles = 3_000_000;
  endfunction

  task body();
    ib_mem_image img;
    int          code;
    reset_dut();
    img = load_program(prog);
    if (errors.size() != 0) return;
    trace_objects();
    tr.min_events = 5;
    for (int unsigned run = 0; run < 2 && errors.size() == 0 && env.failure() == ""; run++) begin
      longint unsigned ovf0 = tr.n_ovf_packets;
      tr.ops.cfg.stop_when_full = run == 0;
      tr.ops.cfg.period         = 1;
      trace_run(img, 1_000_000, code);
      if (code > 0) fail($sformatf("run %0d: exit code %0d", run, code));
      check(tr.n_ovf_status > 0, $sformatf("run %0d: TRSTATUS.OVF never set", run));
      check(tr.n_ovf_packets > ovf0, $sformatf("run %0d: no OVERFLOW packet decoded", run));
      tr.n_ovf_status = 0;
    end
    check(tr.n_resync > 0, "no comparison aligned again after an OVERFLOW");
    note(tr.report());
  endtask

endclass : ib_test_trace_ovf
