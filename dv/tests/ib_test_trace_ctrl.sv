// ib_test_trace_ctrl: the trace registers and controls (trace chapter, "Registers", "Control"
// and "Trace buffer") over APB, under a program (+PROG):
//  - reset values after a debug reset (TRCTRL 0x18, TRSTATUS 0, TRWPTR 0, TRRADDR 0, TRSYNC 64,
//    the ranges 0), TRINFO (SIZE, version 1); PSLVERR for an unlisted offset and for a write to
//    TRSTATUS; TRRADDR written past SIZE reads within it; TRRDATA reads without incrementing,
//    TRRDATAI increments; CLEAR refused while EN = 1;
//  - FLUSH at random times while tracing (stop-when-full): each GAP (flush) is followed by a SYNC
//    and the comparison goes on without loss;
//  - a core reset while tracing (the trace unit keeps running on the debug reset): GAP (core
//    reset), then the program from the boot address after a SYNC;
//  - circular mode with TRSYNC.PERIOD 16 over the whole program: TRSTATUS.WRAP set, the wrapped
//    buffer decoded from TRWPTR (skipping to the first header and SYNC) and compared.
class ib_test_trace_ctrl extends ib_test_trace_base;

  string prog;
  int    phase;  // 0 flush, 2 circular

  function new(ib_tb_vifs vifs);
    super.new("trace_ctrl", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "c_mix";
    name       = {"trace_ctrl_", prog};
    max_cycles = 4_000_000;
  endfunction

  local task reg_chk(bit [11:0] off, bit [31:0] exp, string what);
    bit [31:0] v;
    tr.ops.rd(off, v);
    check(v == exp, $sformatf("%s: %h, expected %h", what, v, exp));
  endtask

  local task registers();
    bit [31:0] v;
    bit        err;
    reg_chk(ib_trace_ops::Trctrl, ib_trace_ops::TrctrlReset, "TRCTRL after reset");
    reg_chk(ib_trace_ops::Trstatus, 32'h0, "TRSTATUS after reset");
    reg_chk(ib_trace_ops::Trwptr, 32'h0, "TRWPTR after reset");
    reg_chk(ib_trace_ops::Trraddr, 32'h0, "TRRADDR after reset");
    reg_chk(ib_trace_ops::Trsync, 32'(ib_trace_ops::TrsyncReset), "TRSYNC after reset");
    reg_chk(ib_trace_ops::Trinfo, {8'h0, ib_trace_ops::FormatVersion, 16'(tr.ops.size_words)},
            "TRINFO");
    for (bit [11:0] o = ib_trace_ops::Trr0lo; o <= ib_trace_ops::Trr1hi; o += 4) begin
      reg_chk(o, 32'h0, $sformatf("range register %h after reset", o));
    end
    dbg.rd(ib_trace_ops::ApbBase + 12'h030, v, err);
    check(err, "read of the unlisted offset 0x130: no PSLVERR");
    dbg.wr(ib_trace_ops::ApbBase + ib_trace_ops::Trstatus, 32'h0, err);
    check(err, "write to TRSTATUS: no PSLVERR");
    tr.ops.wr(ib_trace_ops::Trr0lo, 32'h1235);
    reg_chk(ib_trace_ops::Trr0lo, 32'h1234, "TRR0LO bit 0");
    tr.ops.wr(ib_trace_ops::Trr0lo, 32'h0);
    tr.ops.wr(ib_trace_ops::Trraddr, 32'hffff_0000 | 32'(tr.ops.size_words + 3));
    reg_chk(ib_trace_ops::Trraddr, 32'h3, "TRRADDR written past SIZE");
    tr.ops.rd(ib_trace_ops::Trrdata, v);
    reg_chk(ib_trace_ops::Trraddr, 32'h3, "TRRADDR after a TRRDATA read");
    tr.ops.rd(ib_trace_ops::Trrdatai, v);
    reg_chk(ib_trace_ops::Trraddr, 32'h4, "TRRADDR after a TRRDATAI read");
    tr.ops.wr(ib_trace_ops::Trraddr, 32'(tr.ops.size_words - 1));
    tr.ops.rd(ib_trace_ops::Trrdatai, v);
    reg_chk(ib_trace_ops::Trraddr, 32'h0, "TRRADDR after TRRDATAI at SIZE - 1");
  endtask

  // Beside the program: FLUSH (phase 0) or a core reset (phase 1) at random times.
  task during_run();
    int unsigned n = 0;
    while (!tr.stop_req && errors.size() == 0 && env.failure() == "" && n < 6) begin
      clks(300 + $urandom % 1500);
      if (tr.stop_req || env.sb.tohost_seen) break;
      if (phase == 0) begin
        // Not while the checker reads a window with EN cleared (the FLUSH write sets EN).
        wait (!tr.in_window);
        if (tr.stop_req) break;
        tr.ops.flush();
        n++;
      end else if (phase == 1) begin
        // Core reset only (the debug domain and the trace unit keep running); the image is
        // loaded again while it holds, as in reset_traffic.
        // No APB access while the core domain is in reset (it answers PSLVERR).
        tr.pause = 1'b1;
        wait (!dbg.apb_busy);
        vifs.probe.fetch_enable = 1'b0;
        fork
          vifs.core_cr.pulse_reset(8);
        join_none
        clks(3);
        load_image(img_q);
        clks(8);
        start_fetch();
        clks(20);
        tr.pause = 1'b0;
        n        = 100;
      end
    end
  endtask

  ib_mem_image img_q;

  task body();
    int code;
    reset_dut();
    img_q = load_program(prog);
    if (errors.size() != 0) return;
    trace_objects();
    dbg.settle();
    registers();
    for (phase = 0; phase < 3 && errors.size() == 0 && env.failure() == ""; phase++) begin
      tr.ops.cfg.stop_when_full = phase != 2;
      tr.ops.cfg.period         = 16;
      trace_prepare(img_q);
      if (phase == 0) begin
        bit [31:0] v;
        // CLEAR is refused while EN = 1: TRWPTR stays
        tr.start();
        start_fetch();
        clks(1000);
        tr.ops.wr(ib_trace_ops::Trctrl, tr.ops.ctrl_value(1'b1) | ib_trace_ops::Clear);
        tr.ops.rd(ib_trace_ops::Trwptr, v);
        check(v != 0, "TRWPTR 0 after a CLEAR with EN = 1 (or nothing traced)");
        tr.stop_req = 1'b0;
        fork
          begin
            run_program(max_cycles / 4, code);
            tr.stop_req = 1'b1;
          end
          tr.run_windows();
          during_run();
        join
        tr.finish();
      end else begin
        trace_go(max_cycles / 4, code);
      end
      if (code != 0) fail($sformatf("phase %0d: exit code %0d", phase, code));
    end
    note(tr.report());
  endtask

endclass : ib_test_trace_ctrl
