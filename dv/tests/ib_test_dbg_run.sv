// ib_test_dbg_run: run-control items of the run-control debug chapter under the program
// dbg_run with the reference-model scoreboard:
//  * STOPCOUNT: the halts at dbg_sync1 (STOPCOUNT 0) and dbg_sync2 (STOPCOUNT 1) are held for
//    HoldCycles; the difference of the mcycle reads around each (from the retirement records)
//    must be the cycles between the two reads (STOPCOUNT 0) or those minus the halted cycles
//    (STOPCOUNT 1), within Slack;
//  * a resume at a changed DPC: DPC written with dbg_skip_to | 1 at dbg_sync3 reads
//    dbg_skip_to and the program continues there (the FAIL after the EBREAK is skipped);
//  * a halt request in the WFI wait (no interrupt enabled, the core clock gated): the core
//    halts with CAUSE = halt request and DPC = the model's next PC, and continues after the
//    resume;
//  * EBREAK in U-mode: with EBREAKU the core halts at dbg_ebu1 with PRV = U and DPC there, no
//    record; with EBREAKU clear the EBREAK at dbg_ebu2 raises the breakpoint exception.
// The program must end with exit code 0.
class ib_test_dbg_run extends ib_test_base;

  localparam int unsigned HoldCycles = 3000;
  localparam int unsigned Slack = 4;

  ib_dbg_ops dbg;
  ib_mem_image img;
  // mcycle values and retirement cycles of the reads at dbg_cyc0 .. dbg_cyc3
  bit [31:0] cyc_val[4];
  longint unsigned cyc_at[4];
  bit cyc_seen[4];
  longint unsigned cyc_halted[4];  // halted cycles counted up to each read
  longint unsigned halted_cycles;  // cycles with the core halted

  function new(ib_tb_vifs vifs);
    super.new("dbg_run", vifs);
    max_cycles = 1_000_000;
  endfunction

  task watch();
    bit [31:0] pcs[4];
    for (int i = 0; i < 4; i++) pcs[i] = img.sym($sformatf("dbg_cyc%0d", i));
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.dbg_halted === 1'b1) halted_cycles++;
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < 4; i++) begin
          if (vifs.probe.retire[s].kind == ib_pkg::RET_INSN && vifs.probe.retire[s].pc == pcs[i])
          begin
            cyc_val[i]    = vifs.probe.retire[s].rd_wdata;
            cyc_at[i]     = vifs.probe.cycle;
            cyc_seen[i]   = 1'b1;
            cyc_halted[i] = halted_cycles;
          end
        end
      end
    end
  endtask

  // Holds the halt at sym, then resumes with DCTRL = next (STOPCOUNT is set before the core
  // reaches the next halt).
  task hold_sync(string sym, bit [31:0] next);
    bit ok;
    dbg.wait_sync(img, sym, ok);
    if (!ok) return;
    clks(HoldCycles);
    dbg.resume_past(img.sym(sym), 1'b0, next);
  endtask

  // The mcycle difference of reads a and b against the cycles between them, less the halted
  // cycles when the counter stops while halted.
  function void check_count(int a, int b, bit stop);
    longint unsigned held = cyc_halted[b] - cyc_halted[a];
    longint unsigned span;
    longint          exp;
    longint          got;
    if (!cyc_seen[a] || !cyc_seen[b]) begin
      fail($sformatf("mcycle reads dbg_cyc%0d / dbg_cyc%0d not retired", a, b));
      return;
    end
    span = cyc_at[b] - cyc_at[a];
    exp  = stop ? longint'(span) - longint'(held) : longint'(span);
    got  = longint'(cyc_val[b] - cyc_val[a]);
    check(got <= exp + Slack && got + Slack >= exp, $sformatf(
          "STOPCOUNT %0d: mcycle advanced %0d over %0d cycles with %0d halted, %0d expected",
          stop,
          got,
          span,
          held,
          exp
          ));
    note($sformatf("STOPCOUNT %0d: mcycle +%0d over %0d cycles (%0d halted)", stop, got, span, held
         ));
  endfunction

  task body();
    int                     code;
    bit                     ok;
    bit              [31:0] st;
    bit              [31:0] v;
    longint unsigned        n0;
    int unsigned            waited;
    bit              [31:0] ctl = ib_dbg_ops::EbreakM;
    reset_dut();
    img = load_program("dbg_run");
    if (errors.size() != 0) return;
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
      watch();
    join_none
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl);
    start_fetch();
    // STOPCOUNT 0, then 1
    hold_sync("dbg_sync1", ctl | ib_dbg_ops::StopCount);
    hold_sync("dbg_sync2", ctl);
    // Resume at a changed DPC
    dbg.wait_sync(img, "dbg_sync3", ok);
    if (!ok) return;
    check_count(0, 1, 1'b0);
    check_count(2, 3, 1'b1);
    dbg.wr_ok(ib_dbg_ops::Dpc, img.sym("dbg_skip_to") | 32'h1);
    dbg.rd_ok(ib_dbg_ops::Dpc, v);
    check(v == img.sym("dbg_skip_to"), $sformatf(
          "DPC %h after writing %h", v, img.sym("dbg_skip_to") | 32'h1));
    ib_ref_dpi_pkg::ib_ref_dbg_set_pc(v);
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl | ib_dbg_ops::ResumeReq);
    // The WFI wait: no record and the core clock gated for a while, then the halt request
    waited = 0;
    while (waited < 200 && cycle() < max_cycles - 20_000) begin
      clks(1);
      if (vifs.probe.core_wait[4] === 1'b1 && ib_ref_dpi_pkg::ib_ref_get_pc() >= img.sym("dbg_wfi"))
        waited++;
      else waited = 0;
    end
    check(waited == 200, "the core did not wait in WFI");
    n0 = dbg.n_rec;
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl | ib_dbg_ops::HaltReq);
    dbg.wait_halted(64, 1'b0, st, ok);
    check(ok && ib_dbg_ops::cause(st) == ib_dbg_ops::CauseHaltReq, $sformatf(
          "halt in the WFI wait: ok %0d DSTATUS %h", ok, st));
    check(dbg.n_rec == n0, "records between the WFI wait and the halt");
    dbg.rd_ok(ib_dbg_ops::Dpc, v);
    check(v == ib_ref_dpi_pkg::ib_ref_get_pc() && (v == img.sym("dbg_wfi") + 4 || v == img.sym(
          "dbg_wfi")), $sformatf(
          "halt in WFI: DPC %h, model's next PC %h", v, ib_ref_dpi_pkg::ib_ref_get_pc()));
    // Resume with EBREAKU set: the U-mode EBREAK halts
    ctl |= ib_dbg_ops::EbreakU;
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl | ib_dbg_ops::ResumeReq);
    dbg.wait_sync(img, "dbg_ebu1", ok);
    if (!ok) return;
    dbg.rd_ok(ib_dbg_ops::Dstatus, st);
    check(st[ib_dbg_ops::StPrvLsb+:2] == 2'b00, $sformatf("U-mode EBREAK: DSTATUS %h, PRV U", st));
    check(dbg.last_next_pc == img.sym("dbg_ebu1"), $sformatf(
          "U-mode EBREAK: last record's next PC %h", dbg.last_next_pc));
    // EBREAKU clear: the next U-mode EBREAK raises its exception
    ctl &= ~ib_dbg_ops::EbreakU;
    n0 = env.sb.n_exc;
    dbg.resume_past(img.sym("dbg_ebu1"), 1'b0, ctl);
    run_program(max_cycles - 20_000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    check(env.sb.n_exc == n0 + 1, $sformatf(
          "%0d exceptions after dbg_ebu1, the U-mode breakpoint expected", env.sb.n_exc - n0));
    check(dbg.n_halts == 5, $sformatf("%0d halts, 5 expected", dbg.n_halts));
    note(dbg.lat_summary("halt", dbg.halt_lat));
  endtask

endclass : ib_test_dbg_run
