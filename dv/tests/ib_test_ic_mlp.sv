// ib_test_ic_mlp: program ic_mlp (code in AXI memory): line fills outstanding across redirects.
// The first reads of the lines mlp_fall and mlp_t_next (the prefetches after the misses of
// mlp_a and mlp_t) get a latency of SlowLat cycles, so the demand misses of mlp_t (after the EX
// redirect of the branch) and of mlp_f (after the decode redirect of the jump) are issued while
// they are outstanding. The scoreboard checks every instruction (the wrong-path code is never
// retired); the test checks that three or more reads were outstanding at once (the
// specification allows four, one per fill buffer) and prints the largest number.
class ib_test_ic_mlp extends ib_test_ic_base;

  localparam int unsigned SlowLat = 300;

  function new(ib_tb_vifs vifs);
    super.new("ic_mlp", "ic_mlp", vifs);
  endfunction

  function void final_checks();
    note($sformatf(
         "at most %0d reads outstanding on the instruction master", env.ifetch_mon.max_outstanding
         ));
    check(env.ifetch_mon.max_outstanding >= 3, $sformatf(
          "at most %0d reads outstanding, 3 or more expected", env.ifetch_mon.max_outstanding));
  endfunction

  task body();
    reset_dut();
    if (!load()) return;
    env.axi_i.cfg.add_addr_latency(sym("mlp_fall"), SlowLat);
    env.axi_i.cfg.add_addr_latency(sym("mlp_t_next"), SlowLat);
    run_ic();
  endtask

endclass : ib_test_ic_mlp
