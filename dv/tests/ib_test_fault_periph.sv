// ib_test_fault_periph: the peripheral-port timeout raised as an NMI by the fault collector, with
// program fault_periph (PERIPH_TIMEOUT programmed to 100). The peripheral agent withholds one
// load's response for 400 cycles and answers another in the cycle the counter expires. Checked
// besides the program's own checks, the reference-model scoreboard and the fault-collector
// model (every page read, the NMI request): one timeout and one late response on the bus;
// exactly one NMI taken, more than the timeout and at most the timeout plus 16 cycles after the
// withheld request (the requirement's bound, from the transaction's last progress to the NMI
// trap entry); the figure is printed.
class ib_test_fault_periph extends ib_test_fault_base;

  localparam int unsigned Timeout = 100;

  function new(ib_tb_vifs vifs);
    super.new("fault_periph", vifs);
    max_cycles = 100_000;
  endfunction

  function void configure();
    // A store, B load, C withheld, D store, E at the expiry cycle
    env.periph.cfg.lat_q    = '{1, 1, 400, 1, Timeout};
    env.periph.mon.keep_log = 1'b1;
    // The program sets PERIPH_TIMEOUT before its first peripheral access.
    env.periph.mon.timeout  = Timeout;
  endfunction

  task body();
    int                          code;
    ib_periph_pkg::ib_periph_txn to   [$];
    reset_fault();
    void'(load_fault_program("fault_periph"));
    if (errors.size() != 0) return;
    run_program(max_cycles - 1000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    check(env.periph.cfg.lat_q.size() == 0, $sformatf(
          "%0d listed bus accesses did not happen", env.periph.cfg.lat_q.size()));
    check(env.periph.mon.n_timeouts == 1, $sformatf(
          "%0d timeouts seen, 1 expected", env.periph.mon.n_timeouts));
    check(env.periph.mon.n_late == 1, $sformatf(
          "%0d late responses seen, 1 expected", env.periph.mon.n_late));
    foreach (env.periph.mon.log_q[i]) begin
      if (env.periph.mon.log_q[i].timed_out) to.push_back(env.periph.mon.log_q[i]);
    end
    check(nmi_cycles.size() == 1, $sformatf("%0d NMIs taken, 1 expected", nmi_cycles.size()));
    if (to.size() == 1 && nmi_cycles.size() >= 1) begin
      longint unsigned d = nmi_cycles[0] - to[0].t_req;
      note($sformatf(
           "peripheral timeout to NMI: %0d cycles from the request (timeout %0d + %0d)",
           d,
           Timeout,
           d - Timeout
           ));
      check(d > Timeout && d <= Timeout + 16, $sformatf(
            "NMI %0d cycles after the request, bound %0d", d, Timeout + 16));
    end else begin
      fail($sformatf("%0d timed-out accesses logged", to.size()));
    end
    check_model();
  endtask

endclass : ib_test_fault_periph
