// ib_test_trace_filter: the trace filters on the program trace_mix (+PROG), one run per
// configuration, each compared with the retirement stream where only the records inside the
// filter are expected (the filter model of the trace checks, written from the trace chapter):
// range 0 including [fn_incl, fn_incl_end); range 1 excluding [fn_excl, fn_excl_end); both
// together with range 0 excluding and range 1 including; U-mode records removed (PRIVU 0);
// M-mode records removed (PRIVM 0); tracing started by a trace-start trigger at trig_start_pc
// and stopped by a trace-stop trigger at trig_stop_pc (TRIGSTART, EXEC triggers, M and U) with
// HIT of both triggers checked over APB afterwards; a chained store-address range as the stop
// trigger. Circular mode (each run fits the buffer), TRSYNC.PERIOD 8.
class ib_test_trace_filter extends ib_test_trace_base;

  string prog;

  function new(ib_tb_vifs vifs);
    super.new("trace_filter", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "trace_mix";
    name       = {"trace_filter_", prog};
    max_cycles = 3_000_000;
  endfunction

  task body();
    ib_mem_image img;
    int          code;
    localparam bit [31:0] ExecMU = ib_dbg_ops::TrigExec | ib_dbg_ops::TrigM | ib_dbg_ops::TrigU;
    reset_dut();
    img = load_program(prog);
    if (errors.size() != 0) return;
    trace_objects();
    tr.min_events = 5;
    tr.live_read  = 1'b0;
    for (int unsigned c = 0; c < 7 && errors.size() == 0 && env.failure() == ""; c++) begin
      ib_trace_ops::cfg_t k = tr.ops.cfg;
      k.stop_when_full = 1'b0;
      k.period         = 8;
      k.privm          = 1'b1;
      k.privu          = 1'b1;
      k.trigstart      = 1'b0;
      k.r0mode         = 0;
      k.r1mode         = 0;
      k.r0lo           = img.sym("fn_incl");
      k.r0hi           = img.sym("fn_incl_end");
      k.r1lo           = img.sym("fn_excl");
      k.r1hi           = img.sym("fn_excl_end");
      case (c)
        0:       k.r0mode = 1;
        1:       k.r1mode = 2;
        2: begin
          k.r0mode = 2;
          k.r1mode = 1;
          k.r0lo   = img.sym("fn_excl");
          k.r0hi   = img.sym("fn_excl") + 4;
          k.r1lo   = img.sym("fn_excl");
          k.r1hi   = img.sym("fn_excl_end");
        end
        3:       k.privu = 1'b0;
        4:       k.privm = 1'b0;
        default: k.trigstart = 1'b1;
      endcase
      tr.ops.cfg = k;
      trace_prepare(img);
      if (c == 5) begin
        tr.ops.trigger(0, ExecMU | (32'h1 << ib_trace_ops::TctrlTraceLsb), img.sym("trig_start_pc"
                       ));
        tr.ops.trigger(1, ExecMU | (32'h2 << ib_trace_ops::TctrlTraceLsb), img.sym("trig_stop_pc"));
      end else if (c == 6) begin
        // Start at trig_start_pc; stop at the first store into the stack (a chained range).
        tr.ops.trigger(0, ExecMU | (32'h1 << ib_trace_ops::TctrlTraceLsb), img.sym("trig_start_pc"
                       ));
        tr.ops.trigger(
            1,
            ib_dbg_ops::TrigStore | ib_dbg_ops::TrigM | ib_dbg_ops::TrigGe | ib_dbg_ops::TrigChain,
            env.cfg.DtcmBase);
        tr.ops.trigger(2,
                       ib_dbg_ops::TrigStore | ib_dbg_ops::TrigM | ib_dbg_ops::TrigLt |
                       (32'h2 << ib_trace_ops::TctrlTraceLsb),
                       env.cfg.DtcmBase + 32'h20000);
      end
      trace_go(1_000_000, code);
      if (code > 0) fail($sformatf("configuration %0d: exit code %0d", c, code));
      if (c >= 5) begin
        bit [31:0] hits = ib_trace_dpi_pkg::ib_trace_trigger_hits();
        for (int unsigned n = 0; n < 3; n++) begin
          bit [31:0] v;
          dbg.rd_ok(ib_dbg_ops::Tctrl0 + 12'(8 * n), v);
          check(v[9] == hits[n], $sformatf(
                "configuration %0d: TCTRL%0d %h, HIT %0d expected (trace chain)", c, n, v, hits[n]
                ));
          tr.ops.trigger(n, 32'h0, 32'h0);
        end
        check(hits[0] && hits[1], $sformatf("configuration %0d: trace chains fired %b", c, hits));
      end
    end
    note(tr.report());
  endtask

endclass : ib_test_trace_filter
