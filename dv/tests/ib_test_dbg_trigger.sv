// ib_test_dbg_trigger: the four triggers (run-control debug chapter, Triggers) under the
// program dbg_trig with the reference-model scoreboard, which predicts every trigger hit from
// the trigger configuration the test gives it. The program halts at its EBREAKs (EBREAKM); at
// each the test compares TCTRL0..3 (HIT) with the model, clears them and sets the next
// segment's triggers:
//  * seg1: execute, exact: ACTION 0 on a single instruction and on slot 1 of an ALU pair,
//    ACTION 1 on a single instruction, on slot 1 of a pair and (a load trigger) on a load in
//    slot 1 of a pair: the older instruction retires, DPC = the younger;
//  * seg2: load (ACTION 0) and store (ACTION 1: the store is not performed until the resume)
//    triggers; load triggers on a misaligned and on an unmapped load, which take the
//    breakpoint exception instead of their own;
//  * seg3: a mask trigger over a 32-byte block (loads and a store), an execute range of two
//    chained triggers (ACTION 0), a load trigger with MATCH >= (ACTION 1) and then a load range
//    of two chained triggers whose last one halts;
//  * seg4: M-only and U-only triggers on a subroutine called in M and in U mode, an execute
//    trigger halting in U-mode (DSTATUS.PRV = 0) on a load that a U load trigger also matches
//    (the execute check comes first; after the resume the load takes its exception); at that
//    U-mode halt, CSR and memory commands with M-mode privilege, on a word that a PMP entry
//    denies to U-mode, also with mnstatus.NMIE and mstatus.MPRV set (u_halt_commands);
//  * seg5: an abstract read at a halting load trigger's address while halted does not fire it;
//    a step onto the program's load of it halts with cause trigger and no record; a chain of
//    an execute trigger on that load and a halting load trigger on its address (EXEC mixed
//    with LOAD: the debug chapter's chains never fire, so the model predicts no hit and the
//    HIT bits stay clear) stays armed over the load's execution after the resume.
// At every trigger halt (CAUSE = trigger) the model must predict the halt at DPC; the test
// then compares HIT, disables the triggers that fired and resumes without moving DPC. The
// numbers of trigger halts and breakpoint records are those the program's segments give.
class ib_test_dbg_trigger extends ib_test_base;

  localparam int unsigned ExpHalts = 8;
  localparam int unsigned ExpBreaks = 13;

  ib_dbg_ops dbg;
  ib_mem_image img;
  int unsigned n_halts;
  int unsigned n_breaks;
  int unsigned n_breaks_slot1;
  int unsigned n_pair_halts;
  bit [31:0] buf_addr;
  // Trigger halts at slot 1 of a pair: younger, older
  string pairs[$] = '{"t_pair3", "t_pair2", "t_pair5", "t_pair4"};

  function new(ib_tb_vifs vifs);
    super.new("dbg_trigger", vifs);
    max_cycles = 2_000_000;
  endfunction

  task count_breaks();
    forever begin
      @(posedge vifs.probe.clk);
      for (int s = 0; s < 2; s++) begin
        if (vifs.probe.retire[s].kind == ib_pkg::RET_EXC && vifs.probe.retire[s].cause == 32'd3)
        begin
          n_breaks++;
          if (s == 1) n_breaks_slot1++;
        end
      end
    end
  endtask

  task check_hits(string what);
    for (int n = 0; n < 4; n++) dbg.trig_chk(n, what);
  endtask

  task clear_all();
    for (int n = 0; n < 4; n++) dbg.trig_set(n, 32'h0, 32'h0);
  endtask

  function bit [31:0] sym(string s);
    return img.sym(s);
  endfunction

  // The triggers of segment k, set at dbg_sync<k>.
  task segment(int k);
    localparam bit [31:0] XM = ib_dbg_ops::TrigExec | ib_dbg_ops::TrigM;
    localparam bit [31:0] LM = ib_dbg_ops::TrigLoad | ib_dbg_ops::TrigM;
    localparam bit [31:0] SM = ib_dbg_ops::TrigStore | ib_dbg_ops::TrigM;
    localparam bit [31:0] H = ib_dbg_ops::TrigHalt;
    bit [31:0] v;
    case (k)
      1: begin
        dbg.trig_set(0, XM, sym("t_exec0"));
        dbg.trig_set(1, XM | H, sym("t_exec1"));
        dbg.trig_set(2, XM, sym("t_pair1"));
        dbg.trig_set(3, XM | H, sym("t_pair3"));
      end
      2: begin
        dbg.trig_set(0, LM, buf_addr);
        dbg.trig_set(1, SM | H, buf_addr + 4);
        dbg.trig_set(2, LM, buf_addr + 10);
        dbg.trig_set(3, LM, 32'h3000_0000);
      end
      3: begin
        dbg.trig_set(0, LM | SM | ib_dbg_ops::TrigMask, (buf_addr + 32) | 32'hf);
        dbg.trig_set(1, XM | ib_dbg_ops::TrigGe | ib_dbg_ops::TrigChain, sym("t_rng_lo"));
        dbg.trig_set(2, XM | ib_dbg_ops::TrigLt, sym("t_rng_hi"));
        dbg.trig_set(3, LM | ib_dbg_ops::TrigGe | H, buf_addr + 68);
      end
      4: begin
        dbg.trig_set(0, XM, sym("tr_sub"));
        dbg.trig_set(1, ib_dbg_ops::TrigLoad | ib_dbg_ops::TrigU, buf_addr + 80);
        dbg.trig_set(2, ib_dbg_ops::TrigExec | ib_dbg_ops::TrigU | H, sym("tr_sub_ld"));
      end
      5: begin
        bit [2:0] err;
        dbg.trig_set(0, LM | H, buf_addr);
        dbg.trig_set(1, XM | ib_dbg_ops::TrigChain, sym("t_mix_ld"));
        dbg.trig_set(2, LM | H, buf_addr);
        dbg.mem_access(1'b0, buf_addr, 2, 0, v, err);
        check(err == 0 && v == {ib_ref_dpi_pkg::ib_ref_mem_read8(buf_addr + 3
              ), ib_ref_dpi_pkg::ib_ref_mem_read8(buf_addr + 2), ib_ref_dpi_pkg::ib_ref_mem_read8(
              buf_addr + 1), ib_ref_dpi_pkg::ib_ref_mem_read8(buf_addr)}, $sformatf(
              "abstract read at the trigger address: ERR %0d %h", err, v));
        dbg.rd_ok(ib_dbg_ops::Dstatus, v);
        check(v[ib_dbg_ops::StHalted] && ib_dbg_ops::cause(v) == ib_dbg_ops::CauseEbreak, $sformatf(
              "DSTATUS %h after an abstract read at a trigger address", v));
        check_hits("abstract read while halted:");
      end
      default: ;
    endcase
  endtask

  // After a trigger halt at dpc: the next trigger of a segment that needs a halt first.
  task rearm(bit [31:0] dpc);
    localparam bit [31:0] LM = ib_dbg_ops::TrigLoad | ib_dbg_ops::TrigM;
    if (dpc == sym("t_exec1")) dbg.trig_set(1, LM | ib_dbg_ops::TrigHalt, buf_addr);
    if (dpc == sym("t_ld68")) begin
      dbg.trig_set(1, LM | ib_dbg_ops::TrigGe | ib_dbg_ops::TrigChain, buf_addr + 72);
      dbg.trig_set(2, LM | ib_dbg_ops::TrigLt | ib_dbg_ops::TrigHalt, buf_addr + 76);
    end
  endtask

  // Checked abstract memory read and write of a word (ERR and read data from the model, which
  // takes the write).
  task mem_rd_chk(bit [31:0] addr, string what);
    bit          [31:0] v;
    bit          [ 2:0] err;
    int unsigned        exp;
    int unsigned        pred;
    int                 exp_err;
    dbg.mem_access(1'b0, addr, 2, 32'h0, v, err);
    exp_err = ib_ref_dpi_pkg::ib_ref_dbg_mem_read(addr, 4, v, exp, pred);
    check(err == 3'(exp_err) && (err != 0 || pred == 0 || v == exp), $sformatf(
          "%s: abstract read %h: ERR %0d %h, expected ERR %0d %h", what, addr, err, v, exp_err, exp
          ));
  endtask

  task mem_wr_chk(bit [31:0] addr, bit [31:0] data, string what);
    bit [31:0] unused;
    bit [ 2:0] err;
    int        exp_err = ib_ref_dpi_pkg::ib_ref_dbg_mem_write(addr, 4, data);
    dbg.mem_access(1'b1, addr, 2, data, unused, err);
    check(err == 3'(exp_err), $sformatf(
          "%s: abstract write %h = %h: ERR %0d, expected %0d", what, addr, data, err, exp_err));
  endtask

  // Halted in U-mode (at tr_sub_ld): abstract commands run with M-mode privilege (debug chapter,
  // Abstract commands). CSR commands read and write M-mode CSRs. PMP entry 0 becomes an NA4
  // entry without permissions (L clear) on the word at trig_buf + 84 and entry 1 takes the
  // program's entry 0 (everything, RWX): U-mode may not touch the word, M-mode may. Memory
  // commands read and write it in U-mode, then again with mnstatus.NMIE and mstatus.MPRV set
  // (MPP is U after the MRET into U-mode), which the chapter says they do not apply. Every ERR
  // and value is the reference model's; mstatus and the PMP entries are restored before the
  // resume (NMIE stays set: no NMI is raised in this test).
  task u_halt_commands();
    localparam string W = "U-mode halt";
    bit [31:0] ms;
    bit [31:0] mn;
    bit [31:0] v;
    bit [31:0] word = buf_addr + 84;
    dbg.reg_read_chk(16'h300, ms, {W, ": mstatus"});
    dbg.reg_read_chk(16'h341, v, {W, ": mepc"});
    dbg.reg_write_chk(16'h340, 32'h5a5a_0f0f, {W, ": mscratch"});
    dbg.reg_read_chk(16'h340, v, {W, ": mscratch"});
    dbg.reg_write_chk(16'h3b1, 32'hffff_ffff, {W, ": pmpaddr1"});
    dbg.reg_write_chk(16'h3b0, word >> 2, {W, ": pmpaddr0"});
    dbg.reg_write_chk(16'h3a0, 32'h0000_1f10, {W, ": pmpcfg0"});
    mem_rd_chk(word, W);
    mem_wr_chk(word, 32'hc0de_0001, W);
    mem_rd_chk(word, W);
    dbg.reg_read_chk(16'h744, mn, {W, ": mnstatus"});
    dbg.reg_write_chk(16'h744, mn | 32'h8, {W, ": mnstatus.NMIE"});
    dbg.reg_write_chk(16'h300, ms | 32'h0002_0000, {W, ": mstatus.MPRV"});
    dbg.reg_read_chk(16'h300, v, {W, ": mstatus"});
    mem_rd_chk(word, {W, ", MPRV"});
    mem_wr_chk(word, 32'hc0de_0002, {W, ", MPRV"});
    mem_rd_chk(word, {W, ", MPRV"});
    dbg.reg_write_chk(16'h300, ms, {W, ": mstatus restored"});
    dbg.reg_write_chk(16'h3b0, 32'hffff_ffff, {W, ": pmpaddr0 restored"});
    dbg.reg_write_chk(16'h3a0, 32'h0000_001f, {W, ": pmpcfg0 restored"});
    dbg.reg_write_chk(16'h3b1, 32'h0, {W, ": pmpaddr1 restored"});
  endtask

  task trigger_halt(bit [31:0] st);
    bit          [31:0] dpc;
    int unsigned        fired;
    int                 what = ib_ref_dpi_pkg::ib_ref_dbg_trigger_predict(fired);
    n_halts++;
    dbg.rd_ok(ib_dbg_ops::Dpc, dpc);
    if (ib_ref_dpi_pkg::ib_ref_dbg_trigger_halt(dpc) == 0) begin
      fail($sformatf("trigger halt at %h: %s", dpc, ib_ref_dpi_pkg::ib_ref_last_error()));
      return;
    end
    check_hits($sformatf("trigger halt at %h:", dpc));
    // Pairs: the older instruction has retired normally
    for (int i = 0; i < pairs.size(); i += 2) begin
      if (dpc == sym(pairs[i])) begin
        n_pair_halts++;
        check(
            dbg.last_rec.kind == ib_pkg::RET_INSN && dbg.last_rec.pc == sym(pairs[i+1]), $sformatf(
            "halt at slot 1 %h: last record pc %h kind %0d", dpc, dbg.last_rec.pc, dbg.last_rec.kind
            ));
      end
    end
    if (dpc == sym("tr_sub_ld")) begin
      check(st[ib_dbg_ops::StPrvLsb+:2] == 2'b00, $sformatf("U-mode halt: DSTATUS %h", st));
      u_halt_commands();
    end
    for (int n = 0; n < 4; n++) begin
      if (fired[n]) dbg.trig_set(n, 32'h0, 32'h0);
    end
    rearm(dpc);
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::EbreakM | ib_dbg_ops::ResumeReq);
  endtask

  task body();
    int        code;
    bit [31:0] st;
    bit [31:0] dpc;
    bit        ok;
    int        sync = 0;
    reset_dut();
    img = load_program("dbg_trig");
    if (errors.size() != 0) return;
    buf_addr = img.sym("trig_buf");
    dbg      = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
      count_breaks();
    join_none
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::EbreakM);
    start_fetch();
    while (sync < 5 && errors.size() == 0 && env.failure() == "") begin
      dbg.wait_halted(4000, 1'b0, st, ok);
      if (!ok) begin
        fail($sformatf("no halt after sync %0d", sync));
        return;
      end
      if (ib_dbg_ops::cause(st) == ib_dbg_ops::CauseTrigger) begin
        trigger_halt(st);
        continue;
      end
      sync++;
      dbg.rd_ok(ib_dbg_ops::Dpc, dpc);
      if (ib_dbg_ops::cause(
              st
          ) != ib_dbg_ops::CauseEbreak || dpc != img.sym(
              $sformatf("dbg_sync%0d", sync)
          )) begin
        fail($sformatf("halt with DSTATUS %h at %h, dbg_sync%0d expected", st, dpc, sync));
        return;
      end
      check_hits($sformatf("sync %0d:", sync));
      clear_all();
      segment(sync);
      // The last resume is a step onto a halting load trigger: it halts with cause trigger
      // and no record (the final loop below handles that halt).
      dbg.resume_past(dpc, 1'b0, ib_dbg_ops::EbreakM | (sync == 5 ? ib_dbg_ops::Step : 32'h0));
    end
    // The rest: trigger halts of segment 5, then the end
    fork
      run_program(max_cycles - 10_000, code);
      begin
        while (!env.sb.tohost_seen && errors.size() == 0 && env.failure() == "") begin
          dbg.rd_ok(ib_dbg_ops::Dstatus, st);
          if (st[ib_dbg_ops::StHalted]) begin
            if (ib_dbg_ops::cause(st) == ib_dbg_ops::CauseTrigger) trigger_halt(st);
            else fail($sformatf("halt with DSTATUS %h after the last sync", st));
          end
        end
      end
    join
    if (code != 0) fail($sformatf("exit code %0d", code));
    check(n_halts == ExpHalts, $sformatf("%0d trigger halts, %0d expected", n_halts, ExpHalts));
    check(n_breaks == ExpBreaks, $sformatf(
          "%0d breakpoint records, %0d expected", n_breaks, ExpBreaks));
    check(n_breaks_slot1 != 0, "no trigger exception in slot 1 of a pair");
    check(n_pair_halts == pairs.size() / 2, $sformatf("%0d halts at slot 1", n_pair_halts));
    note($sformatf(
         "%0d trigger halts, %0d breakpoint records (%0d in slot 1), %0d instructions",
         n_halts,
         n_breaks,
         n_breaks_slot1,
         env.sb.n_insn
         ));
  endtask

endclass : ib_test_dbg_trigger
