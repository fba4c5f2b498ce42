// ib_test_trace_ftl_ipc: the FTL kernel (program ftl_kernel, as ftl_ipc) run twice from reset,
// first with the trace off, then with the trace on (circular mode, both privileges, TRSYNC.PERIOD
// 64, the reset value). The encoder never stalls the core, so the kernel's instructions and
// cycles (result words 0 and 1) must be the same in both runs, and the IPC target (>= 1.25,
// ftl) holds with the trace on. While tracing, TRWPTR is read over APB in a loop and the words
// written are counted (modulo SIZE between reads, fewer than SIZE words per read interval);
// the counts at the retirement of the kernel's two minstret reads give the trace bandwidth of
// the kernel in bits per retired instruction (to within the words of one read interval). After
// the run the wrapped buffer is decoded and compared with the retirement stream.
class ib_test_trace_ftl_ipc extends ib_test_trace_base;

  longint unsigned words_total;  // words written since tracing started (polled)
  longint unsigned words_at[2];  // at the two minstret reads
  int unsigned n_marks;
  longint unsigned max_delta;

  function new(ib_tb_vifs vifs);
    super.new("trace_ftl_ipc", vifs);
    max_cycles = 8_000_000;
  endfunction

  // TRWPTR polled while tracing; the minstret reads (csrr rd, minstret) on the retirement port.
  task during_run();
    bit [31:0] wp;
    bit [31:0] prev = 0;
    fork
      begin
        while (!tr.stop_req) begin
          tr.ops.rd(ib_trace_ops::Trwptr, wp);
          words_total += (wp - prev) & (tr.ops.size_words - 1);
          if (((wp - prev) & (tr.ops.size_words - 1)) > max_delta) begin
            max_delta = (wp - prev) & (tr.ops.size_words - 1);
          end
          prev = wp;
        end
      end
      begin
        while (!tr.stop_req && n_marks < 2) begin
          @(posedge vifs.probe.clk);
          for (int s = 0; s < 2; s++) begin
            if (vifs.probe.retire[s].kind == ib_pkg::RET_INSN &&
                (vifs.probe.retire[s].insn & 32'hffff_f07f) == 32'hb020_2073 && n_marks < 2) begin
              words_at[n_marks] = words_total;
              n_marks++;
            end
          end
        end
      end
    join
  endtask

  task body();
    ib_mem_image        img;
    int                 code;
    bit          [31:0] r_off[2];
    real                ipc;
    real                bw;
    reset_dut();
    img = load_program("ftl_kernel");
    if (errors.size() != 0) return;
    run_program(max_cycles / 3, code);
    if (code != 0) begin
      fail($sformatf("trace off: exit code %0d", code));
      return;
    end
    r_off[0] = result(0);
    r_off[1] = result(1);
    trace_objects();
    tr.ops.cfg.stop_when_full = 1'b0;
    tr.ops.cfg.period         = ib_trace_ops::TrsyncReset;
    tr.live_read              = 1'b0;
    trace_run(img, max_cycles / 3, code);
    if (code != 0) begin
      fail($sformatf("trace on: exit code %0d", code));
      return;
    end
    ipc = real'(result(0)) / real'(result(1));
    note($sformatf(
         {
           "FTL kernel, trace off: %0d instructions in %0d cycles (IPC %.3f); ",
           "trace on: %0d in %0d (IPC %.3f)"
         },
         r_off[0],
         r_off[1],
         real'(r_off[0]) / real'(r_off[1]),
         result(
             0
         ),
         result(
             1
         ),
         ipc
         ));
    check(result(0) == r_off[0] && result(1) == r_off[1],
          "the kernel's instructions or cycles differ with the trace on");
    if (env.cfg_id == 0) check(ipc >= 1.25, $sformatf("FTL kernel IPC %.3f below 1.25", ipc));
    check(n_marks == 2, "the kernel's minstret reads were not seen");
    check(max_delta < tr.ops.size_words / 2, $sformatf(
          "TRWPTR moved %0d words between two reads (the count may have missed a wrap)", max_delta
          ));
    if (n_marks == 2 && result(0) != 0) begin
      bw = 32.0 * real'(words_at[1] - words_at[0]) / real'(result(0));
      note($sformatf(
           "FTL kernel trace bandwidth: %0d words for %0d instructions: %.3f bits per instruction",
           words_at[1] - words_at[0],
           result(
               0
           ),
           bw
           ));
    end
    note(tr.report());
  endtask

endclass : ib_test_trace_ftl_ipc
