// ib_test_trace_irq: interrupts, nesting and NMIs under the instruction trace. The generated
// programs and stimulus of irq_rand (interrupt-controller configuration at random, a handler
// that re-enables MIE so that a higher priority preempts it, ib_irq_stim on the pins, the
// interrupt-controller model checking every take) in its profiles 1 (vectored, nesting) and 3
// (vectored, nesting, divides and line-ups), with NMIs from ib_nmi_stim in the second program;
// 250 segments each. The trace (stop-when-full, TRSYNC.PERIOD 32) is checked window by window:
// every interrupt and NMI must appear as a TRAP at the interrupted PC with its cause and the
// handler address, every trap return as a RET, in retirement order.
class ib_test_trace_irq extends ib_test_irq_rand;

  ib_dbg_ops       dbg;
  ib_trace_checker tr;

  function new(ib_tb_vifs vifs);
    super.new(vifs);
    name       = "trace_irq";
    max_cycles = 4_000_000;
  endfunction

  task body();
    int unsigned profiles[2] = '{1, 3};
    dbg = new(this, env.apb, vifs.probe);
    tr  = new(this, dbg, env.trace_mon, env.trace_cov);
    fork
      chk.run();
      stim.run();
      nmi.run();
    join_none
    foreach (profiles[i]) begin
      ib_gen_pkg::ib_rand_prog g;
      ib_mem_image             img;
      int                      code;
      longint unsigned         t0 = chk.n_takes;
      if (errors.size() != 0 || env.failure() != "" || chk.failed) break;
      g            = make(profiles[i]);
      g.n_segments = 250;
      img          = g.generate_program();
      reset_dut();
      load_image(img);
      if (errors.size() != 0) return;
      dbg.settle();
      tr.ops.cfg.stop_when_full = 1'b1;
      tr.ops.cfg.period         = 32;
      tr.setup(img);
      tr.stop_req = 1'b0;
      tr.start();
      stim.enable = 1'b1;
      nmi.enable  = i == 1;
      fork
        begin
          fork
            run_program(1_500_000, code);
            begin
              while (!chk.failed && !env.sb.tohost_seen) vifs.core_cr.wait_clks(16);
            end
          join_any
          disable fork;
          tr.stop_req = 1'b1;
        end
        tr.run_windows();
      join
      stim.enable = 1'b0;
      nmi.enable  = 1'b0;
      tr.finish();
      if (chk.failed) break;
      note($sformatf("program %0d: %0d external interrupts taken", i, chk.n_takes - t0));
      check(chk.n_takes - t0 > 10, "fewer than 10 external interrupts taken");
    end
    if (chk.failed) fail(chk.fail_msg);
    check(chk.model.max_depth >= 2, "no nested interrupt");
    check(env.sb.n_nmi > 0, "no NMI taken");
    note(tr.report());
  endtask

endclass : ib_test_trace_irq
