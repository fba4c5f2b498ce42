// ib_test_fault_rwdt_wfi: the retire watchdog (limit 300) does not count while the core waits
// in WFI or is halted by the debugger, and fires on a hung device access, with program
// fault_rwdt_wfi (phases in its header). The test halts the core over the APB debug port
// (DCTRL.HALTREQ) once the program marks phase 2, keeps it halted for 3000 cycles, then resumes
// it (RESUMEREQ); the peripheral agent answers the one load after 800 cycles. The runs of cycles
// without retirement (fetch enabled) are measured on the retirement port and classed by what
// the test knows: the run that starts at the retirement of the WFI, the run that holds the halt
// window, the others. Expected from the fault-collector chapter (retire watchdog): the WFI and
// halt runs are each longer than three limits and give no expiry; the expiries the fault model
// predicts (and compares with the design's, cycle by cycle) equal the other runs' lengths divided
// by the limit, at least one (the watchdog was armed); one NMI, after the device access; the
// collector's halted input is high over the whole halt window.
class ib_test_fault_rwdt_wfi extends ib_test_fault_base;

  localparam int unsigned Limit = 300;
  localparam int unsigned HaltCycles = 3000;
  localparam bit [31:0] WfiInsn = 32'h1050_0073;

  typedef struct {
    longint unsigned from;       // cycle of the retirement that starts the run
    longint unsigned       len;  // cycles without retirement
    bit                    wfi;  // started by the WFI
  } gap_t;

  gap_t gaps[$];
  longint unsigned t_halted;  // halt window: halted seen .. resume requested
  longint unsigned t_resume;
  bit halt_low;  // the collector's halted input was low inside the window

  function new(ib_tb_vifs vifs);
    super.new("fault_rwdt_wfi", vifs);
    max_cycles = 200_000;
  endfunction

  function void configure();
    env.periph.cfg.lat_q    = '{800};
    env.periph.mon.keep_log = 1'b1;
    env.periph.mon.timeout  = 5000;
  endfunction

  task watch_gaps();
    longint unsigned last = 0;
    bit              last_wfi = 1'b0;
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1 || !vifs.probe.fetch_enable) begin
        last = vifs.probe.cycle;
      end else if (vifs.probe.retire[0].kind == ib_pkg::RET_INSN ||
                   vifs.probe.retire[1].kind == ib_pkg::RET_INSN) begin
        longint unsigned len = vifs.probe.cycle - last - 1;
        if (len >= Limit) gaps.push_back('{last, len, last_wfi});
        last = vifs.probe.cycle;
        last_wfi = (vifs.probe.retire[1].kind == ib_pkg::RET_INSN) ?
            vifs.probe.retire[1].insn == WfiInsn : vifs.probe.retire[0].insn == WfiInsn;
      end
      if (t_halted != 0 && t_resume == 0 && vifs.fault.halted !== 1'b1) halt_low = 1'b1;
    end
  endtask

  task halt_once(ib_dbg_ops dbg);
    bit [31:0] st;
    bit        ok;
    // Phase 2 stores 1 to result word 0 (the start-up code clears the word first).
    while (!(env.sb.results.exists(
        0
    ) && env.sb.results[0] == 1) && errors.size() == 0 && env.failure() == "")
      clks(16);
    if (errors.size() != 0 || env.failure() != "") return;
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::HaltReq);
    dbg.wait_halted(64, 1'b0, st, ok);
    check(ok, $sformatf("core not halted: DSTATUS %h", st));
    if (!ok) return;
    while (vifs.fault.halted !== 1'b1) clks(1);
    t_halted = cycle();
    clks(HaltCycles);
    t_resume = cycle();
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
  endtask

  task body();
    int              code;
    ib_dbg_ops       dbg;
    longint unsigned exp_n = 0;
    int              n_wfi = 0;
    int              n_halt = 0;
    reset_fault();
    void'(load_fault_program("fault_rwdt_wfi"));
    if (errors.size() != 0) return;
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      watch_gaps();
      halt_once(dbg);
    join_none
    run_program(max_cycles - 5000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    check(env.periph.cfg.lat_q.size() == 0, "the peripheral load did not happen");
    check(t_resume != 0, "the core was not halted");
    check(!halt_low, "the fault collector's halted input was low while the core was halted");
    foreach (gaps[i]) begin
      bit    in_halt = t_halted != 0 && gaps[i].from < t_halted &&
          gaps[i].from + gaps[i].len >= t_resume;
      string what = gaps[i].wfi ? "WFI" : in_halt ? "debug halt" : "other";
      note($sformatf(
           "run without retirement from cycle %0d: %0d cycles (%s)", gaps[i].from, gaps[i].len, what
           ));
      if (gaps[i].wfi) begin
        n_wfi++;
        check(gaps[i].len > 3 * Limit, "the WFI run is not longer than three limits");
      end else if (in_halt) begin
        n_halt++;
        check(gaps[i].len > 3 * Limit, "the halt run is not longer than three limits");
      end else begin
        exp_n += gaps[i].len / Limit;
      end
    end
    check(n_wfi == 1 && n_halt == 1, $sformatf(
          "%0d WFI runs and %0d halt runs, one each expected", n_wfi, n_halt));
    note($sformatf(
         "%0d expiries predicted by the fault model, %0d expected", env.fault_model.n_rwdt, exp_n));
    check(env.fault_model.n_rwdt == exp_n, $sformatf(
          "%0d retire-watchdog expiries, %0d expected (none in WFI or halt)",
          env.fault_model.n_rwdt,
          exp_n
          ));
    check(exp_n >= 1, "no expiry on the hung device access: the watchdog was not armed");
    check(result(1) == 0, $sformatf("CNT_FATAL %0d after WFI and halt", result(1)));
    check(nmi_cycles.size() == 1, $sformatf("%0d NMIs taken, 1 expected", nmi_cycles.size()));
    if (env.periph.mon.log_q.size() == 1 && nmi_cycles.size() >= 1) begin
      check(nmi_cycles[0] > env.periph.mon.log_q[0].t_rsp,
            "NMI taken before the device access completed");
    end
    check_model();
  endtask

endclass : ib_test_fault_rwdt_wfi
