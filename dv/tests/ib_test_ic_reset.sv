// ib_test_ic_reset: reset under instruction-fetch traffic. The program c_mix runs from AXI memory
// (memory model at random latency with reordering); three times the core reset is asserted at a
// random cycle while line fills are outstanding on the instruction master (their responses are
// lost with the reset), the program is reloaded during the reset and restarted; the fourth run
// must reach its end under the scoreboard. The instruction-master checker sees no response to a
// read from before the reset and no ID reused while outstanding.
class ib_test_ic_reset extends ib_test_ic_base;

  function new(ib_tb_vifs vifs);
    super.new("ic_reset", "c_mix", vifs);
  endfunction

  task body();
    int unsigned n_hit = 0;
    reset_dut();
    if (!load()) return;
    for (int k = 0; k < 3; k++) begin
      longint unsigned t0;
      start_fetch();
      // Into the program's first misses (after the tag initialization), then the next cycle
      // with reads outstanding, a few cycles into it (at most 20000 cycles).
      clks(300 + $urandom % 500);
      t0 = cycle();
      while (env.ifetch_mon.outstanding() == 0 && cycle() - t0 < 20000) clks(1);
      clks($urandom % 3);
      while (env.ifetch_mon.outstanding() == 0 && cycle() - t0 < 20000) clks(1);
      if (env.ifetch_mon.outstanding() != 0) n_hit++;
      note($sformatf(
           "reset %0d with %0d reads outstanding, %0d instructions retired",
           k,
           env.ifetch_mon.outstanding(),
           env.sb.n_insn
           ));
      vifs.probe.fetch_enable = 1'b0;
      fork
        vifs.core_cr.pulse_reset(8);
      join_none
      clks(3);
      if (!load()) return;
      clks(8);
      if (env.failure() != "") return;
    end
    check(n_hit == 3, $sformatf("only %0d of 3 resets came with reads outstanding", n_hit));
    run_ic();
  endtask

endclass : ib_test_ic_reset
