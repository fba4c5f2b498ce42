// ib_test_fault_rwdt: the retire watchdog on a hung device access, with program fault_rwdt
// (watchdog limit 300 cycles, safe state on a second expiry, PERIPH_TIMEOUT 3000). The
// peripheral agent answers the one load after 1350 cycles. Checked besides the program's own
// checks, the reference-model scoreboard and the fault-collector model (which predicts every
// expiry of the retire watchdog cycle by cycle and checks each page read and output): the number
// of expiries equals the longest run of cycles without retirement divided by the limit, the
// handler drained as many records, the safe state is set and stays set, no reset request, one
// NMI, taken after the device access completed.
class ib_test_fault_rwdt extends ib_test_fault_base;

  localparam int unsigned Limit = 300;
  localparam int unsigned Latency = 1350;

  longint unsigned max_gap;  // longest run of cycles without retirement while fetch is enabled

  function new(ib_tb_vifs vifs);
    super.new("fault_rwdt", vifs);
    max_cycles = 100_000;
  endfunction

  function void configure();
    env.periph.cfg.lat_q    = '{Latency};
    env.periph.mon.keep_log = 1'b1;
    env.periph.mon.timeout  = 3000;
  endfunction

  task watch_gaps();
    longint unsigned last = 0;
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1 || !vifs.probe.fetch_enable) begin
        last = vifs.probe.cycle;
      end else if (vifs.probe.retire[0].kind == ib_pkg::RET_INSN ||
                   vifs.probe.retire[1].kind == ib_pkg::RET_INSN) begin
        if (vifs.probe.cycle - last - 1 > max_gap) max_gap = vifs.probe.cycle - last - 1;
        last = vifs.probe.cycle;
      end
    end
  endtask

  task body();
    int code;
    bit safe_seen = 0;
    bit safe_dropped = 0;
    reset_fault();
    void'(load_fault_program("fault_rwdt"));
    if (errors.size() != 0) return;
    fork
      watch_gaps();
      forever begin
        @(posedge vifs.probe.clk);
        if (vifs.probe.safe_state === 1'b1) safe_seen = 1;
        else if (safe_seen) safe_dropped = 1;
      end
    join_none
    run_program(max_cycles - 1000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    check(env.periph.cfg.lat_q.size() == 0, "the peripheral load did not happen");
    note($sformatf(
         "longest run without retirement %0d cycles, %0d expiries predicted",
         max_gap,
         env.fault_model.n_rwdt
         ));
    check(env.fault_model.n_rwdt == max_gap / Limit, $sformatf(
          "%0d expiries, %0d expected", env.fault_model.n_rwdt, max_gap / Limit));
    check(env.fault_model.n_rwdt >= 2, "fewer than two expiries: the test does not cover both");
    check(result(0) == env.fault_model.n_rwdt, $sformatf(
          "the handler drained %0d records, %0d expiries", result(0), env.fault_model.n_rwdt));
    check(safe_seen && !safe_dropped && vifs.probe.safe_state === 1'b1,
          "safe state not set, or not sticky");
    check(vifs.probe.reset_req === 1'b0, "reset request without its action configured");
    check(nmi_cycles.size() == 1, $sformatf("%0d NMIs taken, 1 expected", nmi_cycles.size()));
    if (env.periph.mon.log_q.size() == 1 && nmi_cycles.size() >= 1) begin
      check(nmi_cycles[0] > env.periph.mon.log_q[0].t_rsp,
            "NMI taken before the device access completed");
    end
    check_model();
  endtask

endclass : ib_test_fault_rwdt
