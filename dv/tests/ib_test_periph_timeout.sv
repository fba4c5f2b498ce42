// ib_test_periph_timeout: the peripheral port's response timeout (Cfg.PeriphTimeoutReset cycles)
// with program periph_timeout, under the reference-model scoreboard. The peripheral agent takes
// the latency of each bus access from a list: one load's response withheld for 600 cycles (the
// access completes with a precise load access fault at the timeout; the late response is
// dropped; accesses before it comes fault without a bus cycle), a load and a store answered in
// the cycle the counter expires (normal responses), and a store answered one cycle after it
// (store access fault). Checks besides the program's own and the scoreboard's (the model takes
// each access fault only where the bus monitor saw an error, a timeout or the quarantine):
// the monitor saw two timeouts and two dropped late responses, and the responses at the expiry
// cycle as normal; the peripheral-port checker saw no request while a late response was due;
// each timed-out access's fault retired within 16 cycles after the expiry; four access faults
// in the peripheral region retired, with the causes and addresses in program order.
class ib_test_periph_timeout extends ib_test_base;

  typedef struct {
    longint unsigned cycle;
    bit [31:0]       cause;
    bit [31:0]       tval;
  } fault_t;

  fault_t faults[$];

  function new(ib_tb_vifs vifs);
    super.new("periph_timeout", vifs);
    max_cycles = 200_000;
  endfunction

  function void configure();
    int unsigned t = env.cfg.PeriphTimeoutReset;
    // A, B, C (withheld), G1, G2, H (expiry cycle), I (expiry cycle), I2, J (expiry + 1), K
    env.periph.cfg.lat_q    = '{1, 1, 600, 1, 1, t, t, 1, t + 1, 1};
    env.periph.mon.keep_log = 1'b1;
  endfunction

  // Access faults retired in the peripheral region.
  task watch_faults();
    forever begin
      @(posedge vifs.probe.clk);
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (vifs.probe.rst_n === 1'b1 && r.kind == ib_pkg::RET_EXC &&
            (r.cause == 32'd5 || r.cause == 32'd7) &&
            ib_pkg::ib_region(
                env.cfg, r.tval
            ) == ib_pkg::REGION_PERIPH) begin
          fault_t f;
          f.cycle = vifs.probe.cycle;
          f.cause = r.cause;
          f.tval  = r.tval;
          faults.push_back(f);
        end
      end
    end
  endtask

  task body();
    int code;
    bit [31:0] p = env.cfg.PeriphBase;
    int unsigned t = env.cfg.PeriphTimeoutReset;
    bit [31:0] exp_cause[4] = '{5, 5, 7, 7};
    bit [31:0] exp_tval[4] = '{p + 4, p + 8, p + 8, p + 20};
    ib_periph_pkg::ib_periph_txn to[$];
    reset_dut();
    void'(load_program("periph_timeout"));
    if (errors.size() != 0) return;
    fork
      watch_faults();
    join_none
    run_program(max_cycles - 1000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    check(env.periph.cfg.lat_q.size() == 0, $sformatf(
          "%0d listed bus accesses did not happen", env.periph.cfg.lat_q.size()));
    check(env.periph.mon.n_timeouts == 2, $sformatf(
          "%0d timeouts seen, 2 expected", env.periph.mon.n_timeouts));
    check(env.periph.mon.n_late == 2, $sformatf(
          "%0d late responses seen, 2 expected", env.periph.mon.n_late));
    check(env.sb.n_quarantine_faults == 2, $sformatf(
          "%0d faults without a bus cycle, 2 expected", env.sb.n_quarantine_faults));
    foreach (env.periph.mon.log_q[i]) begin
      ib_periph_pkg::ib_periph_txn x = env.periph.mon.log_q[i];
      if (x.timed_out) to.push_back(x);
      else if (x.t_rsp - x.t_req == t) begin
        check(!x.err, $sformatf("response in the expiry cycle taken as an error: %s", x.sprint()));
        note($sformatf("response in the expiry cycle (%0d cycles): %s", t, x.sprint()));
      end
    end
    check(faults.size() == 4, $sformatf(
          "%0d access faults in the peripheral region, 4 expected", faults.size()));
    foreach (faults[i]) begin
      if (i < 4) begin
        check(faults[i].cause == exp_cause[i] && faults[i].tval == exp_tval[i], $sformatf(
              "fault %0d: cause %0d mtval %h, expected cause %0d mtval %h",
              i,
              faults[i].cause,
              faults[i].tval,
              exp_cause[i],
              exp_tval[i]
              ));
      end
    end
    // The timed-out accesses are faults 0 (load) and 3 (store).
    if (to.size() == 2 && faults.size() == 4) begin
      longint unsigned d0 = faults[0].cycle - to[0].t_req;
      longint unsigned d1 = faults[3].cycle - to[1].t_req;
      note($sformatf(
           "timeouts: faults retired %0d and %0d cycles after the requests (timeout %0d)", d0, d1, t
           ));
      check(d0 > t && d0 <= t + 16, $sformatf("load fault %0d cycles after the request", d0));
      check(d1 > t && d1 <= t + 16, $sformatf("store fault %0d cycles after the request", d1));
    end else begin
      fail($sformatf("%0d timed-out accesses logged", to.size()));
    end
  endtask

endclass : ib_test_periph_timeout
