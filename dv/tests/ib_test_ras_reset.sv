// ib_test_ras_reset: prediction state from power-up (program ras_calls, code entirely in the
// ITCM). The simulation starts with every flop and RAM at a random value (the testbench's
// random initial state; each test name gives its own fixed seed: ras_reset, ras_reset_s2 ..),
// both TCMs are written (cleared, then the image) before fetch is enabled, and the program makes
// calls, returns (also with the return stack empty and after mispredicts and traps restored
// it) while interrupt source 1 is pulsed at random (every 100 to 600 cycles, one to three
// cycles high), each interrupt taken and returned from. Checks, besides the reference model on
// every retired instruction: exit code 0 (the program's recursion sum), at least MinIrq
// interrupts taken; in ib_top (no lockstep) no read of the AXI instruction master outside the
// lines the image occupies and their next lines (ib_ifetch_region_monitor: the image is in
// the ITCM, so none at all); in ib_top_ls in lock mode (IB_TB_LS build) ls_err_o stays low and
// the outputs of the two complexes never diverge (testbench comparison), besides ib_ls_checker.
class ib_test_ras_reset extends ib_test_base;

  localparam int unsigned MinIrq = 20;

  ib_ifetch_region_monitor rmon;
  local bit running;
  local int unsigned n_pulses;

  function new(string name, ib_tb_vifs vifs);
    super.new(name, vifs);
    max_cycles = 400_000;
  endfunction

  local task pulses();
    while (running) begin
      clks(100 + $urandom % 501);
      if (!running) break;
      env.irq.drv.pulse_irq(1, 1 + $urandom % 3);
      n_pulses++;
    end
  endtask

  // Lock mode: the first divergence or ls_err_o, as soon as seen.
  local task watch_ls();
    while (running) begin
      clks(16);
      if (vifs.ls.div_seen) begin
        fail($sformatf(
             "lock mode: the complexes' outputs diverged at cycle %0d (groups %b)",
             vifs.ls.div_cycle,
             vifs.ls.div_groups
             ));
        return;
      end
      if (vifs.ls.err_seen) begin
        fail($sformatf(
             "lock mode: ls_err_o rose at cycle %0d (ERR_GROUPS %b)",
             vifs.ls.err_cycle,
             vifs.ls.err_groups
             ));
        return;
      end
    end
  endtask

  task body();
    ib_mem_image img;
    int          code;
    bit          ls = vifs.ls.present;
    note($sformatf(
         "%s build, power-up state random (seed of the test name)",
         ls ? "lockstep (lock mode)" : "ib_top"
         ));
    reset_dut();
    img = load_program("ras_calls");
    if (errors.size() != 0) return;
    if (ls) begin
      vifs.ls.obs_clear = 1'b1;
      clks(2);
      vifs.ls.obs_clear = 1'b0;
    end else begin
      rmon = new(vifs.axi_i);
      rmon.use_image(img);
      fork
        rmon.run();
      join_none
    end
    running = 1'b1;
    fork
      pulses();
      if (ls) watch_ls();
    join_none
    run_program(max_cycles - 20_000, code);
    running = 1'b0;
    if (code != 0 && code != -1) fail($sformatf("exit code %0d", code));
    if (code == 0) begin
      note($sformatf(
           "%0d interrupts taken (%0d pulses), recursion sum %0d, %0d iterations",
           result(
               0
           ),
           n_pulses,
           result(
               1
           ),
           result(
               2
           )
           ));
      check(result(0) >= MinIrq, $sformatf(
            "%0d interrupts taken, at least %0d expected", result(0), MinIrq));
    end
    if (ls) begin
      check(!vifs.ls.div_seen, $sformatf(
            "lock mode: the complexes' outputs diverged at cycle %0d (groups %b)",
            vifs.ls.div_cycle,
            vifs.ls.div_groups
            ));
      check(!vifs.ls.err_seen, $sformatf(
            "lock mode: ls_err_o rose at cycle %0d (ERR_GROUPS %b)",
            vifs.ls.err_cycle,
            vifs.ls.err_groups
            ));
    end else begin
      note($sformatf(
           "instruction master: %0d reads, %0d outside the image's lines", rmon.n_reads, rmon.n_bad
           ));
      if (rmon.failed) fail(rmon.fail_msg);
    end
  endtask

endclass : ib_test_ras_reset
