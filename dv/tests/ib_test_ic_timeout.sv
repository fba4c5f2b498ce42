// ib_test_ic_timeout: program ic_timeout (code in AXI memory): the instruction master's per-ID
// read timeout at its reset limit (Cfg.AxiTimeoutReset cycles without progress). The memory
// model gives the first fill of each function's line a fixed first-beat latency:
//   tmo_exact   the beat handshakes in the cycle the counter expires: a normal response
//   tmo_expire  one cycle later: the read expires, the fill completes with an error and the call
//               faults; the late response (right after the expiry) is dropped
//   tmo_late    3000 cycles after the expiry: fault, the retry runs on another ID while the
//               expired one is quarantined, the late response comes and is dropped
// The instruction-master checker models the expiry from the handshakes and accepts the faults of
// the expired reads only; it also checks that no read uses a quarantined ID. The test checks the
// counts: one first beat in the expiry cycle, two expiries, two late responses ended.
class ib_test_ic_timeout extends ib_test_ic_base;

  function new(ib_tb_vifs vifs);
    super.new("ic_timeout", "ic_timeout", vifs);
    max_cycles = 1_000_000;
  endfunction

  function void final_checks();
    note($sformatf(
         {
           "timeouts: %0d first beats in the expiry cycle, %0d expiries, %0d late beats, ",
           "%0d late responses ended"
         },
         env.ifetch_mon.n_expiry_cycle_beats,
         env.ifetch_mon.n_expired,
         env.ifetch_mon.n_late_beats,
         env.ifetch_mon.n_late_done
         ));
    check(env.ifetch_mon.n_expiry_cycle_beats == 1, $sformatf(
          "%0d first beats in the expiry cycle, 1 expected", env.ifetch_mon.n_expiry_cycle_beats));
    check(env.ifetch_mon.n_expired == 2, $sformatf(
          "%0d expiries, 2 expected", env.ifetch_mon.n_expired));
    check(env.ifetch_mon.n_late_done == 2, $sformatf(
          "%0d late responses ended, 2 expected", env.ifetch_mon.n_late_done));
    check(env.sb.n_exc == 2, $sformatf("%0d exceptions retired, 2 expected", env.sb.n_exc));
  endfunction

  task body();
    int unsigned limit = env.cfg.AxiTimeoutReset;
    reset_dut();
    if (!load()) return;
    // First beat latency + 1 cycles after the address handshake (free R channel, rready high).
    env.axi_i.cfg.r_gap_pct = 0;
    env.axi_i.cfg.add_addr_latency(sym("tmo_exact"), limit - 1);
    env.axi_i.cfg.add_addr_latency(sym("tmo_expire"), limit);
    env.axi_i.cfg.add_addr_latency(sym("tmo_late"), limit + 3000);
    run_ic();
  endtask

endclass : ib_test_ic_timeout
