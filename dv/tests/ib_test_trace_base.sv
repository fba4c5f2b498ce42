// ib_test_trace_base: frame of the instruction-trace tests. trace_run() resets the core and the
// debug domain, loads an image (backdoor), gives it to the trace decoder, configures the trace
// unit over APB (tr.ops.cfg as set by the test), enables tracing before fetch, runs the program
// to its tohost store while the checker follows it window by window (ib_trace_checker), then
// checks the last window. A hook (during_run) runs beside the program for the tests' own
// stimulus (halts, steps, interrupts).
virtual class ib_test_trace_base extends ib_test_base;

  ib_dbg_ops       dbg;
  ib_trace_checker tr;

  function new(string name, ib_tb_vifs vifs);
    super.new(name, vifs);
  endfunction

  // Creates the debug operations and the checker (after the environment exists).
  function void trace_objects();
    if (dbg == null) dbg = new(this, env.apb, vifs.probe);
    if (tr == null) tr = new(this, dbg, env.trace_mon, env.trace_cov);
  endfunction

  // Beside the program: the test's own stimulus; returns when done or when tr.stop_req is set.
  virtual task during_run();
  endtask

  // Reset, the image loaded by backdoor and given to the decoder, the trace configuration
  // written (EN = 0) and the buffer cleared, in every run of a test (errors of an earlier run do
  // not stop it; one logged while loading this image does). Trace triggers are written after
  // this.
  task trace_prepare(ib_mem_image img);
    int unsigned n_err;
    trace_objects();
    reset_dut();
    n_err = errors.size();
    load_image(img);
    if (errors.size() != n_err) return;
    dbg.settle();
    tr.setup(img);
  endtask

  // Tracing enabled, then fetch: the program runs to its end (exit code in code, -1 on time-out)
  // with the checker's windows and during_run beside it; the last window is checked.
  task trace_go(longint unsigned limit, output int code);
    code         = -1;
    tr.stop_req  = 1'b0;
    tr.end_index = 0;
    tr.start();
    fork
      begin
        run_program(limit, code);
        // The stream ends with the last record the filters trace before the program's end
        // (an address range, a privilege filter or a stop trigger ends it earlier).
        tr.end_index =
            ib_trace_dpi_pkg::ib_trace_exp_traced_end(ib_trace_dpi_pkg::ib_trace_exp_size());
        tr.stop_req = 1'b1;
      end
      tr.run_windows();
      during_run();
    join
    tr.finish();
  endtask

  // One run: prepared and started whatever earlier runs logged; not started if its preparation
  // logged an error.
  task trace_run(ib_mem_image img, longint unsigned limit, output int code);
    int unsigned n_err;
    code  = -1;
    n_err = errors.size();
    trace_prepare(img);
    if (errors.size() != n_err) return;
    trace_go(limit, code);
  endtask

endclass : ib_test_trace_base
