// ib_test_dbg_rand: halt, resume and single step at random times under the constrained-random
// instruction stream (ib_rand_prog), with the reference-model scoreboard checking every record.
// Six programs, two of each kind: with AMOs, device accesses and an NMI handler (NMIE set);
// balanced with exceptions and compressed code; pairing and hazard heavy. While each runs, the
// debugger halts after a random gap (0 to 30 cycles for the first halts, then 20 to 800) and
// checks CAUSE = halt request, DPC = the model's next PC and no record while halted; at a third
// of the halts it reads up to four random GPRs (those the program has written), mstatus and,
// once a trap has written them, mepc, mcause and mtval by abstract commands and compares them
// with the model; at a quarter it reads two data-window words and at another quarter writes a
// byte, halfword or word there (the model takes it); then, at random, it
// resumes at once or after up to 600 cycles, or single-steps 1 to 4 times (STEPIE at random:
// exactly one record per step, DPC = the model's next PC, no interrupt or NMI with STEPIE = 0)
// before resuming. In the program with the NMI handler the test raises the NMI at some halts
// and before some steps and holds it: it must not be taken while halted, nor by a step with
// STEPIE = 0, and must be taken after the resume. With +CORE_PS / +DBG_PS the core and debug
// clock periods change (other clock ratios). The variant with random triggers (dbg_rand_trig)
// sets new random triggers at half of the halts (the model predicts every hit) and checks
// every trigger halt (model prediction at DPC, HIT), also one that a step runs into.
class ib_test_dbg_rand extends ib_test_base;

  ib_dbg_ops       dbg;
  int unsigned     n_halts;
  int unsigned     n_steps;
  int unsigned     n_nmi_halted;  // halts during which the NMI was held
  int unsigned     n_nmi_step;  // steps with STEPIE = 0 while the NMI was held
  int unsigned     n_nmi_after;  // NMIs held during a halt taken after the resume
  bit              nmi_prog;  // the running program has an NMI handler
  bit              nmi_held;  // the test holds the NMI input high
  longint unsigned traps0;  // exception and interrupt records before the running program
  bit              trig_en;  // random triggers (dbg_rand_trig)
  bit              prog_done;  // the running program has ended
  bit              haltreq_left;  // a halt request was written while a trigger halted the core
  int unsigned     n_trig_halts;
  int unsigned     n_trig_sets;
  longint unsigned nmi_seen;  // NMI records seen (by the monitor below)

  longint unsigned core_ps;  // clock periods of this variant (0: the testbench's)
  longint unsigned dbg_ps;

  function new(ib_tb_vifs vifs, string name = "dbg_rand", longint unsigned core_ps = 0,
               longint unsigned dbg_ps = 0, bit trig_en = 1'b0);
    super.new(name, vifs);
    max_cycles   = 4_000_000;
    this.core_ps = core_ps;
    this.dbg_ps  = dbg_ps;
    this.trig_en = trig_en;
  endfunction

  // Random triggers, also given to the model: execute triggers on the code (ACTION 1), load
  // and store triggers on the data window (exact with ACTION 0 or 1; mask and range with
  // ACTION 1: a skipped instruction could change the program's course), M and sometimes U.
  task random_triggers();
    bit [31:0] dwin = env.cfg.DtcmBase;
    for (int n = 0; n < 4; n++) dbg.trig_chk(n, "before new triggers:");
    for (int n = 0; n < 4; n++) begin
      bit [31:0] c;
      bit [31:0] a;
      bit [31:0] kinds;
      bit        exec = $urandom % 3 == 0;
      if (exec) kinds = ib_dbg_ops::TrigExec;
      else if ($urandom % 3 == 0) kinds = ib_dbg_ops::TrigLoad | ib_dbg_ops::TrigStore;
      else if ($urandom % 2) kinds = ib_dbg_ops::TrigLoad;
      else kinds = ib_dbg_ops::TrigStore;
      kinds |= ib_dbg_ops::TrigM | (($urandom % 4 == 0) ? ib_dbg_ops::TrigU : 32'h0);
      // Execute triggers near the next PC (code likely to run soon), data triggers anywhere in
      // the data window.
      a = exec ? ib_ref_dpi_pkg::ib_ref_get_pc() + 2 * ($urandom % 96) :
          dwin + ((32'($urandom) % 32'h1000) & ~32'h3);
      case ($urandom % 4)
        0:       c = kinds | ((!exec && $urandom % 2) ? 32'h0 : ib_dbg_ops::TrigHalt);
        1: begin
          c = kinds | ib_dbg_ops::TrigMask | ib_dbg_ops::TrigHalt;
          a |= (32'h1 << (1 + $urandom % 10)) - 1;
        end
        2: begin
          if (n < 3) begin
            dbg.trig_set(n, kinds | ib_dbg_ops::TrigGe | ib_dbg_ops::TrigChain, a);
            n++;
            a += 4 + ((32'($urandom) % 512) & ~32'h3);
            c = kinds | ib_dbg_ops::TrigLt | ib_dbg_ops::TrigHalt;
          end else c = 32'h0;
        end
        default: c = 32'h0;
      endcase
      dbg.trig_set(n, c, a);
    end
    n_trig_sets++;
  endtask

  // A halt with cause trigger (DSTATUS st): the model must predict it at DPC; HIT compared;
  // the triggers that fired are disabled (the resume then executes the instruction).
  task trigger_halt(bit [31:0] st);
    int unsigned        fired;
    bit          [31:0] dpc;
    void'(ib_ref_dpi_pkg::ib_ref_dbg_trigger_predict(fired));
    n_trig_halts++;
    dbg.rd_ok(ib_dbg_ops::Dpc, dpc);
    if (ib_ref_dpi_pkg::ib_ref_dbg_trigger_halt(dpc) == 0) begin
      fail($sformatf("trigger halt at %h: %s", dpc, ib_ref_dpi_pkg::ib_ref_last_error()));
      return;
    end
    for (int n = 0; n < 4; n++) dbg.trig_chk(n, $sformatf("trigger halt at %h:", dpc));
    for (int n = 0; n < 4; n++) if (fired[n]) dbg.trig_set(n, 32'h0, 32'h0);
  endtask

  // Resumes and waits for RESUMEACK. The core may halt again (a trigger on one of the next
  // instructions) before the APB write has completed: the caller sees that halt next.
  task resume();
    bit [31:0] st;
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
    for (int i = 0; i < 16; i++) begin
      dbg.rd_ok(ib_dbg_ops::Dstatus, st);
      if (st[ib_dbg_ops::StResumeAck]) return;
    end
    fail($sformatf("no RESUMEACK after the resume: DSTATUS %h", st));
  endtask

  // Waits n cycles; a trigger halt meanwhile is checked and resumed.
  task wait_gap(int unsigned n);
    bit [31:0] st;
    for (int unsigned i = 0; i < n && !prog_done && errors.size() == 0; i++) begin
      clks(1);
      if (trig_en && vifs.probe.dbg_halted === 1'b1) begin
        dbg.rd_ok(ib_dbg_ops::Dstatus, st);
        if (!st[ib_dbg_ops::StHalted]) continue;
        if (haltreq_left && ib_dbg_ops::cause(st) == ib_dbg_ops::CauseHaltReq) begin
          // The halt request written while a trigger had already halted the core.
          bit [31:0] dpc;
          haltreq_left = 1'b0;
          dbg.rd_ok(ib_dbg_ops::Dpc, dpc);
          check(dpc == ib_ref_dpi_pkg::ib_ref_get_pc(), $sformatf(
                "DPC %h, model's next PC %h", dpc, ib_ref_dpi_pkg::ib_ref_get_pc()));
          resume();
          continue;
        end
        if (ib_dbg_ops::cause(st) != ib_dbg_ops::CauseTrigger) begin
          fail($sformatf("halt with DSTATUS %h while running", st));
          return;
        end
        trigger_halt(st);
        resume();
      end
    end
  endtask

  function ib_gen_pkg::ib_rand_prog make(int unsigned profile);
    ib_gen_pkg::ib_rand_prog g = tcm_prog(32'h8000);
    g.n_segments = 300;
    case (profile % 3)
      0: begin
        g.periph_base = env.cfg.PeriphBase;
        g.nmi_vector  = env.cfg.NmiVector;
        g.w_amo       = 10;
        g.w_dev       = 6;
      end
      1: begin
        g.w_rvc = 25;
        g.w_exc = 15;
        g.w_csr = 8;
      end
      default: begin
        g.allow_exc = 1'b0;
        g.w_pair    = 30;
        g.w_mem     = 20;
        g.w_muldiv  = 12;
      end
    endcase
    return g;
  endfunction

  task watch_nmi();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.retire[0].kind == ib_pkg::RET_INTR && vifs.probe.retire[0].nmi === 1'b1) begin
        nmi_seen++;
        if (nmi_held) begin
          nmi_held = 1'b0;
          vifs.irq.nmi <= 1'b0;
          n_nmi_after++;
        end
      end
    end
  endtask

  task raise_nmi();
    if (!nmi_prog || nmi_held) return;
    nmi_held = 1'b1;
    vifs.irq.nmi <= 1'b1;
  endtask

  task halt_once();
    bit              [31:0] st;
    bit              [31:0] v;
    bit                     ok;
    longint unsigned        n0;
    bit              [31:0] ie;
    bit              [15:0] trap_csrs[4] = '{16'h300, 16'h341, 16'h342, 16'h343};
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::HaltReq);
    dbg.wait_halted(64, 1'b0, st, ok);
    if (!ok) begin
      fail("core did not halt within 64 DSTATUS reads");
      return;
    end
    n_halts++;
    if (trig_en && ib_dbg_ops::cause(st) == ib_dbg_ops::CauseTrigger) begin
      // A trigger halted the core before the halt request did; the request may still be
      // pending and halt the core again after the resume.
      trigger_halt(st);
      haltreq_left = 1'b1;
    end else begin
      check(ib_dbg_ops::cause(st) == ib_dbg_ops::CauseHaltReq, $sformatf(
            "DSTATUS %h: cause %0d, halt request expected", st, ib_dbg_ops::cause(st)));
    end
    dbg.rd_ok(ib_dbg_ops::Dpc, v);
    check(v == ib_ref_dpi_pkg::ib_ref_get_pc(), $sformatf(
          "DPC %h, model's next PC %h", v, ib_ref_dpi_pkg::ib_ref_get_pc()));
    if (trig_en && $urandom % 2 == 0) random_triggers();
    n0 = dbg.n_rec;
    // Abstract register reads against the model: GPRs and trap CSRs
    if ($urandom % 3 == 0) begin
      for (int i = 0; i < 4; i++) begin
        int unsigned r = $urandom % 32;
        // A GPR the program has not written holds the register file's random start value.
        if (dbg.gpr_written[r]) dbg.reg_read_chk(ib_dbg_ops::RegGpr0 + 16'(r), v, "random halt");
      end
      // mepc, mcause and mtval have no reset value: read once a trap has written them.
      foreach (trap_csrs[i]) begin
        if (i == 0 || env.sb.n_exc + env.sb.n_intr > traps0) begin
          dbg.reg_read_chk(trap_csrs[i], v, "random halt");
        end
      end
    end
    // Abstract reads of the data window against the model
    if ($urandom % 4 == 0) begin
      for (int i = 0; i < 2; i++) begin
        bit          [31:0] a = env.cfg.DtcmBase + ((32'($urandom) % 32'h1000) & ~32'h3);
        bit          [ 2:0] err;
        int unsigned        exp;
        int unsigned        pred;
        dbg.mem_access(1'b0, a, 2, 0, v, err);
        void'(ib_ref_dpi_pkg::ib_ref_dbg_mem_read(a, 4, v, exp, pred));
        check(err == 0 && v == exp, $sformatf(
              "abstract read %h at a random halt: ERR %0d %h, model %h", a, err, v, exp));
      end
    end
    // Abstract writes into the data window, seen by the program's later loads
    if ($urandom % 4 == 0) begin
      int unsigned sz = $urandom % 3;
      bit [31:0] a = env.cfg.DtcmBase + ((32'($urandom) % 32'h1000) & ~((32'h1 << sz) - 1));
      bit [31:0] w = $urandom;
      bit [2:0] err;
      void'(ib_ref_dpi_pkg::ib_ref_dbg_mem_write(a, 1 << sz, w));
      dbg.mem_access(1'b1, a, sz, w, v, err);
      check(err == 0, $sformatf("abstract write %h at a random halt: ERR %0d", a, err));
    end
    if ($urandom % 3 == 0) begin
      raise_nmi();
      if (nmi_held) n_nmi_halted++;
    end
    case ($urandom % 4)
      0, 1: ;
      2:    clks($urandom % 600);
      default: begin
        int unsigned k = 1 + $urandom % 4;
        for (int unsigned i = 0; i < k && errors.size() == 0; i++) begin
          if (env.sb.tohost_seen || env.failure() != "") break;
          if ($urandom % 4 == 0) raise_nmi();
          ie = ($urandom % 2) ? ib_dbg_ops::StepIe : 32'h0;
          if (nmi_held && ie == 0) n_nmi_step++;
          n0 = dbg.n_rec;
          dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::Step | ie | ib_dbg_ops::ResumeReq);
          dbg.wait_halted(64, 1'b1, st, ok);
          if (!ok) begin
            fail($sformatf("step %0d: no halt", n_steps));
            return;
          end
          n_steps++;
          if (trig_en && ib_dbg_ops::cause(st) == ib_dbg_ops::CauseTrigger) begin
            // A step onto a halting trigger: no record.
            check(dbg.n_rec == n0, $sformatf("step to a trigger halt: %0d records", dbg.n_rec - n0
                  ));
            trigger_halt(st);
            continue;
          end
          check(ib_dbg_ops::cause(st) == ib_dbg_ops::CauseStep, $sformatf(
                "step: DSTATUS %h, cause step expected", st));
          check(dbg.n_rec == n0 + 1, $sformatf("step: %0d records, 1 expected", dbg.n_rec - n0));
          check(ie != 0 || dbg.last_rec.kind != ib_pkg::RET_INTR, $sformatf(
                "step with STEPIE = 0: interrupt record at %h (nmi %0d)",
                dbg.last_rec.pc,
                dbg.last_rec.nmi
                ));
          dbg.rd_ok(ib_dbg_ops::Dpc, v);
          check(v == ib_ref_dpi_pkg::ib_ref_get_pc(), $sformatf(
                "step: DPC %h, model's next PC %h", v, ib_ref_dpi_pkg::ib_ref_get_pc()));
        end
        n0 = dbg.n_rec;
      end
    endcase
    clks($urandom % 40);
    check(dbg.n_rec == n0, "records while halted");
    resume();
  endtask

  task body();
    void'($value$plusargs("CORE_PS=%d", core_ps));
    void'($value$plusargs("DBG_PS=%d", dbg_ps));
    if (core_ps != 0) vifs.core_cr.period_ps = core_ps;
    if (dbg_ps != 0) vifs.dbg_cr.period_ps = dbg_ps;
    note($sformatf(
         "core clock %0d ps, debug clock %0d ps", vifs.core_cr.period_ps, vifs.dbg_cr.period_ps));
    dbg = new(this, env.apb, vifs.probe);
    fork
      dbg.monitor();
      watch_nmi();
    join_none
    for (int unsigned p = 0; p < 6 && errors.size() == 0 && env.failure() == ""; p++) begin
      ib_gen_pkg::ib_rand_prog g = make(p);
      ib_mem_image             img = g.generate_program();
      int                      code;
      int unsigned             h0 = n_halts;
      longint unsigned         n0 = env.sb.n_insn;
      nmi_prog = g.nmi_vector != 0;
      traps0   = env.sb.n_exc + env.sb.n_intr;
      reset_dut();
      load_image(img);
      if (errors.size() != 0) return;
      dbg.settle();
      prog_done = 1'b0;
      // Triggers survive the core reset: each program starts without them.
      if (trig_en) for (int n = 0; n < 4; n++) dbg.trig_set(n, 32'h0, 32'h0);
      fork
        begin
          run_program(1_200_000, code);
          prog_done = 1'b1;
        end
        while (!prog_done && errors.size() == 0 && env.failure() == "") begin
          wait_gap(n_halts - h0 < 6 ? $urandom % 30 : 20 + $urandom % 780);
          if (prog_done || env.sb.tohost_seen) break;
          halt_once();
        end
      join
      if (nmi_held) begin
        nmi_held = 1'b0;
        vifs.irq.nmi <= 1'b0;
      end
      if (code != 0) fail($sformatf("program %0d: exit code %0d", p, code));
      if (nmi_prog) env.sb.check_no_unclaimed_device_access();
      note($sformatf(
           "program %0d: %0d halts, %0d instructions retired", p, n_halts - h0, env.sb.n_insn - n0
           ));
      check(n_halts - h0 >= 5, $sformatf("program %0d: only %0d halts", p, n_halts - h0));
    end
    if (trig_en) begin
      note($sformatf("%0d trigger settings, %0d trigger halts", n_trig_sets, n_trig_halts));
      check(n_trig_halts != 0, "no trigger halt");
    end
    check(n_nmi_halted != 0 && n_nmi_after != 0, $sformatf(
          "NMI held during %0d halts, taken after %0d resumes", n_nmi_halted, n_nmi_after));
    note($sformatf(
         "%0d halts, %0d steps, NMI held in %0d halts and %0d steps with STEPIE 0, %0d taken after",
         n_halts,
         n_steps,
         n_nmi_halted,
         n_nmi_step,
         n_nmi_after
         ));
    note(dbg.lat_summary("halt", dbg.halt_lat));
    note(dbg.lat_summary("resume", dbg.resume_lat));
  endtask

endclass : ib_test_dbg_rand
