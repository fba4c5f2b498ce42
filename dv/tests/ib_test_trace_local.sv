// ib_test_trace_local: self-hosted trace through the core-local page (program trace_local,
// +PROG): the program configures, clears and enables the trace unit through LPAGE_TRACE, reads
// TRWPTR and that many words with TRRDATAI while tracing, then disables tracing, waits for BUSY
// = 0 and reads the rest. The test follows the program's TRCTRL writes on the core-local block
// (enabling the filter model when EN is written 1, disabling it a few cycles after EN is written
// 0), takes every TRRDATAI value from the retirement port (the scoreboard checks each against
// the block's answer) and checks: TRINFO (result word 1); the words read while tracing (as many
// as the TRWPTR read then, result word 2) decode as complete packets and match the retirement
// stream; all words (result word 3 of them) decode, match and end with the GAP of the disable.
class ib_test_trace_local extends ib_test_trace_base;

  string prog;
  bit [31:0] words[$];

  function new(ib_tb_vifs vifs);
    super.new("trace_local", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "trace_local";
    name       = {"trace_local_", prog};
    max_cycles = 1_000_000;
  endfunction

  // The program's accesses: TRCTRL writes on the core-local block, TRRDATAI loads retired.
  local task follow();
    bit [31:0] ctrl = tr.ops.local_addr(ib_trace_ops::Trctrl);
    bit [31:0] rdi = tr.ops.local_addr(ib_trace_ops::Trrdatai);
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.fault.local_valid === 1'b1 && vifs.fault.local_req.we &&
          vifs.fault.local_req.addr == ctrl) begin
        if (vifs.fault.local_req.wdata[0]) begin
          ib_trace_dpi_pkg::ib_trace_set_enable(1);
        end else begin
          fork
            begin
              clks(4);
              ib_trace_dpi_pkg::ib_trace_set_enable(0);
            end
          join_none
        end
      end
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (r.kind == ib_pkg::RET_INSN && r.mem_valid && !r.mem_we && r.mem_addr == rdi) begin
          words.push_back(r.rd_wdata);
        end
      end
    end
  endtask

  task body();
    ib_mem_image        img;
    int                 code;
    bit          [31:0] live   [$];
    int unsigned        n_live;
    reset_dut();
    img = load_program(prog);
    if (errors.size() != 0) return;
    trace_objects();
    // The program's configuration: stop-when-full, both privileges, TRSYNC.PERIOD 8.
    tr.ops.cfg.stop_when_full = 1'b1;
    tr.ops.cfg.period         = 8;
    dbg.settle();
    tr.set_image(img);
    ib_trace_dpi_pkg::ib_trace_cfg(1, 1, 0, 0, 0, 0, 0, 0, 0);
    env.trace_mon.enable = 1'b1;
    tr.min_events        = 20;
    fork
      follow();
    join_none
    run_program(max_cycles - 10_000, code);
    clks(20);
    env.trace_mon.enable = 1'b0;
    if (code != 0) begin
      fail($sformatf("exit code %0d", code));
      return;
    end
    check(result(1) == {8'h0, ib_trace_ops::FormatVersion, 16'(tr.ops.size_words)}, $sformatf(
          "TRINFO read through the page %h", result(1)));
    n_live = result(2);
    check(words.size() == result(3), $sformatf(
          "%0d TRRDATAI reads retired, TRWPTR %0d", words.size(), result(3)));
    check(n_live > 0 && n_live <= result(3), $sformatf(
          "TRWPTR while tracing %0d, after %0d", n_live, result(3)));
    for (int unsigned i = 0; i < n_live && i < words.size(); i++) live.push_back(words[i]);
    env.trace_cov.hit(ib_trace_cov::TR_READ_LOCAL_LIVE);
    void'(tr.check_words(live, 1'b0, 1'b0, 1'b0, "core-local page, read while tracing"));
    env.trace_cov.hit(ib_trace_cov::TR_READ_LOCAL);
    if (tr.check_words(words, 1'b0, 1'b0, 1'b1, "core-local page, after tracing")) begin
      check(ib_trace_dpi_pkg::ib_trace_stat(ib_trace_dpi_pkg::StatGapReason0 + 3) == 1,
            "the words read after tracing do not end with the GAP of the disable");
    end
    note(tr.report());
  endtask

endclass : ib_test_trace_local
