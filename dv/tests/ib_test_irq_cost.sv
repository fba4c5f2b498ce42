// ib_test_irq_cost: the cost of one interrupt take with the nesting handlers of irq_rand. The
// programs of irq_rand's vectored nesting profile (window of 8 instructions) and its direct
// nesting profile (window of 12) run with sparse requests (one event per 200 cycles per source
// set, the wake-up source every 3,000 cycles at most) and no NMIs, so most takes find no handler
// open; programs run per profile until MinTakes isolated takes are measured. Every take is checked as in irq_rand (reference model, interrupt-controller model,
// retake, latency, program progress); the figure is ib_irq_checker's take cost: the cycles from
// the interrupt's record on the retirement port to the interrupted program's next retirement,
// over the takes served with no other entry in between (minimum, median, mean, maximum).
class ib_test_irq_cost extends ib_test_irq_rand;

  function new(ib_tb_vifs vifs);
    super.new(vifs);
    name       = "irq_cost";
    max_cycles = 4_000_000;
  endfunction

  localparam int unsigned MinTakes = 30;  // isolated takes per profile
  localparam int unsigned MaxProgs = 8;  // programs per profile at most

  task body();
    int unsigned profiles[2] = '{1, 2};
    string       what    [2] = '{"vectored nesting handler", "direct nesting handler"};
    fork
      chk.run();
      stim.run();
    join_none
    chk.progress_limit = ProgressLimit;
    foreach (profiles[i]) begin
      chk.take_cost.delete();
      for (int p = 0; p < MaxProgs && chk.take_cost.size() < MinTakes; p++) begin
        ib_gen_pkg::ib_rand_prog g = make(profiles[i]);
        ib_mem_image             img;
        int                      code;
        g.irq_rd_high = 1'b0;  // the handlers whose take cost is measured read VECTOR only
        img           = g.generate_program();
        if (errors.size() != 0 || env.failure() != "" || chk.failed) break;
        stim.rate     = 200;
        stim.wake_max = 3000;
        reset_dut();
        load_image(img);
        if (errors.size() != 0) return;
        stim.enable = 1'b1;
        fork
          begin
            fork
              run_program(1_500_000, code);
              begin
                while (!chk.failed && !env.sb.tohost_seen) vifs.core_cr.wait_clks(16);
              end
            join_any
            disable fork;
          end
        join
        stim.enable = 1'b0;
        if (chk.failed) break;
        env.sb.check_no_unclaimed_device_access();
      end
      if (chk.failed || errors.size() != 0) break;
      note($sformatf("%s: %s", what[i], chk.cost_report()));
      check(chk.take_cost.size() >= MinTakes, $sformatf(
            "fewer than %0d isolated takes measured", MinTakes));
    end
    if (chk.failed) fail(chk.fail_msg);
    note(chk.report());
  endtask

endclass : ib_test_irq_cost
