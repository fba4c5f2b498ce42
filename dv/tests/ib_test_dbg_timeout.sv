// ib_test_dbg_timeout: the APB timeout and accesses during a core reset (run-control debug
// chapter, APB timeout; APB4 port and clock crossing) under the program +PROG with the
// reference-model scoreboard. The testbench stops the core clock (core_cr.hold) at a random
// time; an access then gets no answer and must complete with PSLVERR and PRDATA 0 after
// TimeoutCycles debug cycles (within Tol); until the late answer has arrived every further
// access answers PSLVERR in its second access-phase cycle (one wait state); after the core
// clock runs again accesses cross again (DID, DCTRL read back). A DCTRL write that timed out
// may have been performed: DCTRL then reads the old or the new value. Then core resets of
// random length with accesses at random phases: each completes within the driver's bound, with
// its value or with PSLVERR and PRDATA 0. Then the program, loaded again, must end with exit
// code 0. The variants dbg_timeout_c200 (core clock 200 MHz) and dbg_timeout_dfast (debug
// clock 500 MHz, faster than the core's 425 MHz) run the same at other clock ratios.
class ib_test_dbg_timeout extends ib_test_base;

  localparam int unsigned TimeoutCycles = 256;
  localparam int unsigned Tol = 4;

  string prog;
  longint unsigned core_ps;  // clock periods of this variant (0: the testbench's)
  longint unsigned dbg_ps;

  function new(ib_tb_vifs vifs, string name = "dbg_timeout", longint unsigned core_ps = 0,
               longint unsigned dbg_ps = 0);
    super.new(name, vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "";
    this.name    = {name, "_", prog};
    this.core_ps = core_ps;
    this.dbg_ps  = dbg_ps;
    max_cycles   = 2_000_000;
  endfunction

  // One access as a transaction (wait states and time-out of the driver kept).
  task xfer(bit write, bit [11:0] addr, bit [31:0] wdata, output ib_apb_pkg::ib_apb_txn x);
    x       = new();
    x.write = write;
    x.addr  = addr;
    x.wdata = wdata;
    x.strb  = write ? 4'hf : 4'h0;
    env.apb.drv.transfer(x);
    check(!x.timed_out, $sformatf("APB %s: no PREADY within the driver's bound", x.sprint()));
  endtask

  task timeout_once(ib_dbg_ops dbg, bit write);
    ib_apb_pkg::ib_apb_txn        x;
    bit                    [31:0] ctl0;
    bit                    [31:0] ctl1 = ib_dbg_ops::StopCount | ib_dbg_ops::EbreakU;
    bit                    [31:0] v;
    dbg.rd_ok(ib_dbg_ops::Dctrl, ctl0);
    clks($urandom % 50);
    vifs.core_cr.hold = 1'b1;
    if (write) xfer(1'b1, ib_dbg_ops::Dctrl, ctl1 ^ ctl0, x);
    else xfer(1'b0, ib_dbg_ops::Did, 32'h0, x);
    check(x.slverr && x.rdata == 0, $sformatf("access with the core clock stopped: %s", x.sprint()
          ));
    check(x.wait_states + Tol >= TimeoutCycles && x.wait_states <= TimeoutCycles + Tol, $sformatf(
          "time-out after %0d wait states, %0d expected", x.wait_states, TimeoutCycles));
    for (int i = 0; i < 3; i++) begin
      xfer(i % 2, i == 0 ? ib_dbg_ops::Did : ib_dbg_ops::Dctrl, 32'h0, x);
      check(x.slverr && x.rdata == 0 && x.wait_states == 1, $sformatf(
            "access before the late answer: %s", x.sprint()));
    end
    vifs.dbg_cr.wait_clks(20 + $urandom % 100);
    vifs.core_cr.hold = 1'b0;
    // The late answer arrives within a few cycles of the core clock and is dropped.
    vifs.dbg_cr.wait_clks(16);
    dbg.rd_ok(ib_dbg_ops::Did, v);
    check(v == ib_dbg_ops::DidValue, $sformatf("DID %h after the time-out", v));
    dbg.rd_ok(ib_dbg_ops::Dctrl, v);
    check(v == ctl0 || (write && v == (ctl1 ^ ctl0)), $sformatf(
          "DCTRL %h after the time-out (was %h)", v, ctl0));
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl0);
  endtask

  task body();
    ib_dbg_ops             dbg;
    int                    code;
    ib_apb_pkg::ib_apb_txn x;
    if (prog == "") begin
      fail("no +PROG given");
      return;
    end
    if (core_ps != 0) vifs.core_cr.period_ps = core_ps;
    if (dbg_ps != 0) vifs.dbg_cr.period_ps = dbg_ps;
    note($sformatf(
         "core clock %0d ps, debug clock %0d ps", vifs.core_cr.period_ps, vifs.dbg_cr.period_ps));
    reset_dut();
    void'(load_program(prog));
    if (errors.size() != 0) return;
    env.apb.drv.max_wait = 4 * TimeoutCycles;
    dbg                  = new(this, env.apb, vifs.probe);
    dbg.settle();
    start_fetch();
    for (int i = 0; i < 6 && errors.size() == 0; i++) timeout_once(dbg, i % 2);
    // Core resets with accesses at random phases
    for (int r = 0; r < 4 && errors.size() == 0; r++) begin
      int unsigned len = 2 + $urandom % 40;
      fork
        begin
          clks($urandom % 20);
          vifs.core_cr.pulse_reset(len);
        end
        for (int i = 0; i < 6; i++) begin
          xfer(1'b0, (i % 2) ? ib_dbg_ops::Did : ib_dbg_ops::Dstatus, 32'h0, x);
          check(x.slverr ? x.rdata == 0 : (i % 2 == 0 || x.rdata == ib_dbg_ops::DidValue),
                $sformatf("access around a core reset: %s", x.sprint()));
        end
      join
    end
    // The program, loaded again, from its start
    reset_dut();
    void'(load_program(prog));
    if (errors.size() != 0) return;
    dbg.settle();
    run_program(max_cycles - 10_000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
  endtask

endclass : ib_test_dbg_timeout
