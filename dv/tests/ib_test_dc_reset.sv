// ib_test_dc_reset: reset under D-cache traffic. A random program with its data in AXI memory
// (the dc_rand balanced profile) runs with the data master's memory model at random latency,
// reordering and backpressure; the core reset is asserted at a random cycle while refills and
// write-backs are in flight (the memory model drops them). While the reset holds, the TCMs and
// the working set are reloaded; the program then runs again to its end under the scoreboard
// (the D-cache starts empty: every line invalid), its final flush leaves the AXI memory model
// equal to the model's memory, and the data master is idle.
class ib_test_dc_reset extends ib_test_base;

  function new(ib_tb_vifs vifs);
    super.new("dc_reset", vifs);
    max_cycles = 3_000_000;
  endfunction

  function void configure();
    env.axi_d.cfg.lat_max   = 30;
    env.axi_d.cfg.b_lat_max = 30;
    env.axi_d.cfg.stall_pct = 2;
  endfunction

  task body();
    ib_test_dc_rand          r = new(vifs);
    ib_gen_pkg::ib_rand_prog g;
    ib_mem_image             img;
    int                      code;
    int unsigned             busy = 0;
    r.env = env;
    g     = r.make(0);
    img   = g.generate_program();
    reset_dut();
    load_image(img);
    if (errors.size() != 0) return;
    start_fetch();
    clks(3000 + $urandom % 5000);
    // Reset with bursts in flight (wait up to 2000 cycles for some).
    while (env.axi_d.drv.outstanding() == 0 && busy < 2000) begin
      clks(1);
      busy++;
    end
    note($sformatf(
         "reset with %0d instructions retired, %0d data-master bursts in flight",
         env.sb.n_insn,
         env.axi_d.drv.outstanding()
         ));
    check(env.axi_d.drv.outstanding() != 0, "no data-master burst in flight at the reset");
    vifs.probe.fetch_enable = 1'b0;
    fork
      vifs.core_cr.pulse_reset(8);
    join_none
    clks(3);
    load_image(img);
    clks(8);
    run_program(1_500_000, code);
    if (errors.size() != 0 || env.failure() != "") return;
    clks(200);
    check(env.axi_d.drv.outstanding() == 0, "data master not idle after the program");
    r.errors = errors;
    r.compare_memory(g, 0);
    foreach (r.errors[i]) if (i >= errors.size()) errors.push_back(r.errors[i]);
    note(env.dc_chk.summary());
  endtask

endclass : ib_test_dc_reset
