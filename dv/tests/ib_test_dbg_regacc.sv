// ib_test_dbg_regacc: abstract register access (run-control debug chapter, Abstract commands)
// under the program dbg_absreg with the reference-model scoreboard. The program halts at its
// EBREAKs (DCTRL.EBREAKM); at each halt the test reads and writes registers, checks every read
// and every ERR against the model (which takes every accepted write), moves DPC past the
// EBREAK (through DPC or the abstract dpc) and resumes, and the program uses what was written:
//  * before the first halt: a command while the core runs is ERR 1 and runs nothing;
//  * sync1: every GPR read (model values), x0 written and read as 0, x1 .. x31 written with
//    random values (x31 the program's store buffer) and read back; unsupported commands (REGNO
//    past f31, 0x1040; TYPE 2, SIZE or POSTINC in a register access, reserved bits) are ERR 5;
//    ERR is sticky, a command while ERR != 0 is ignored (the register keeps its value), W1C
//    clears;
//  * sync2: every GPR read (the program's stores are checked by the model), the saved GPRs
//    restored; mscratch and mtvec written (the program reads them and takes an ECALL to the
//    written mtvec); CSRs that do not exist and writes to read-only CSRs are ERR 3 and change
//    nothing; misa, mhartid, mvendorid read; dpc read and written by abstract access;
//  * sync3: mcycle and minstret read twice 2000 cycles apart, with STOPCOUNT 0 (mcycle advances
//    by at least the wait, minstret does not) and 1 (neither changes); mepc, mstatus, minstret,
//    mcycle written (the program reads them and takes MRET to the written mepc);
//  * sync4: every GPR read; a0 written with 0, the exit code of the program.
class ib_test_dbg_regacc extends ib_test_base;

  localparam int unsigned Wait = 2000;

  function new(ib_tb_vifs vifs);
    super.new("dbg_regacc", vifs);
    max_cycles = 300_000;  // about 7 times the measured run (39,200 cycles, ftl and channel)
  endfunction

  task read_all_gprs(ib_dbg_ops dbg, string what, output bit [31:0] v[32]);
    for (int i = 0; i < 32; i++) begin
      dbg.reg_read_chk(ib_dbg_ops::RegGpr0 + 16'(i), v[i], $sformatf("%s x%0d", what, i));
    end
  endtask

  // Expects ERR 5 for cmd, with nothing run.
  task unsupported(ib_dbg_ops dbg, bit [31:0] cmd);
    bit [2:0] err;
    dbg.abs_run(cmd, err);
    check(err == ib_dbg_ops::ErrUnsupported, $sformatf("ABSCMD %h: ERR %0d, 5 expected", cmd, err));
    if (err != ib_dbg_ops::ErrNone) dbg.abs_clear();
  endtask

  // STOPCOUNT: mcycle and minstret read Wait cycles apart while halted.
  task counters(ib_dbg_ops dbg, bit stop);
    bit [31:0] c0;
    bit [31:0] c1;
    bit [31:0] i0;
    bit [31:0] i1;
    dbg.reg_read_chk(16'hB00, c0, "mcycle");
    dbg.reg_read_chk(16'hB02, i0, "minstret");
    clks(Wait);
    dbg.reg_read_chk(16'hB00, c1, "mcycle");
    dbg.reg_read_chk(16'hB02, i1, "minstret");
    check(i1 == i0, $sformatf("STOPCOUNT %0d: minstret %h then %h while halted", stop, i0, i1));
    if (stop) begin
      check(c1 == c0, $sformatf("STOPCOUNT 1: mcycle %h then %h while halted", c0, c1));
    end else begin
      check(c1 - c0 >= Wait, $sformatf(
            "STOPCOUNT 0: mcycle %h then %h, %0d cycles later", c0, c1, Wait));
    end
  endtask

  task body();
    ib_dbg_ops dbg;
    ib_mem_image img;
    int code;
    bit ok;
    bit [31:0] v;
    bit [31:0] saved[32];
    bit [31:0] now[32];
    bit [2:0] err;
    bit [31:0] ctl = ib_dbg_ops::EbreakM;
    bit [15:0] missing[$] = '{16'h5C0, 16'h105, 16'h180, 16'h7FF, 16'hB03 + 16'd29};
    reset_dut();
    img = load_program("dbg_absreg");
    if (errors.size() != 0) return;
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
    join_none
    // ERR 1: a command while the core is not halted runs nothing.
    dbg.wr_ok(ib_dbg_ops::AbsData0, 32'h1234_5678);
    dbg.abs_run(ib_dbg_ops::cmd_reg(1'b1, ib_dbg_ops::RegGpr0 + 16'd5), err);
    check(err == ib_dbg_ops::ErrNotHalted, $sformatf("command while running: ERR %0d", err));
    dbg.abs_clear();
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl);
    start_fetch();
    // sync1
    dbg.wait_sync(img, "dbg_sync1", ok);
    if (!ok) return;
    read_all_gprs(dbg, "sync1", saved);
    dbg.reg_write_chk(ib_dbg_ops::RegGpr0, $urandom, "x0");
    dbg.reg_read_chk(ib_dbg_ops::RegGpr0, v, "x0");
    check(v == 0, $sformatf("x0 reads %h", v));
    for (int i = 1; i < 32; i++) begin
      dbg.reg_write_chk(ib_dbg_ops::RegGpr0 + 16'(i), i == 31 ? img.sym("dbg_gpr_buf") : $urandom,
                        $sformatf("x%0d", i));
    end
    read_all_gprs(dbg, "sync1 written", now);
    unsupported(dbg, ib_dbg_ops::cmd_reg(1'b0, 16'h1040));  // past f31
    unsupported(dbg, ib_dbg_ops::cmd_reg(1'b0, 16'hFFFF));
    unsupported(dbg, (32'h2 << ib_dbg_ops::AbsTypeLsb) | 32'h1005);
    unsupported(dbg, (32'h2 << ib_dbg_ops::AbsSizeLsb) | 32'h1005);
    unsupported(dbg, ib_dbg_ops::AbsPostInc | 32'h1005);
    unsupported(dbg, (32'h1 << 20) | 32'h1005);
    // Sticky ERR: a command while ERR != 0 is ignored.
    dbg.wr_ok(ib_dbg_ops::AbsData0, ~now[5]);
    dbg.abs_run(ib_dbg_ops::cmd_reg(1'b0, 16'h1040), err);
    check(err == ib_dbg_ops::ErrUnsupported, $sformatf("ERR %0d, 5 expected", err));
    dbg.abs_run(ib_dbg_ops::cmd_reg(1'b1, ib_dbg_ops::RegGpr0 + 16'd5), err);
    check(err == ib_dbg_ops::ErrUnsupported, $sformatf("ERR %0d after an ignored command", err));
    dbg.abs_clear();
    dbg.reg_read_chk(ib_dbg_ops::RegGpr0 + 16'd5, v, "x5 after an ignored write");
    dbg.resume_past(img.sym("dbg_sync1"), 1'b0, ctl);
    // sync2
    dbg.wait_sync(img, "dbg_sync2", ok);
    if (!ok) return;
    read_all_gprs(dbg, "sync2", now);
    for (int i = 1; i < 32; i++) begin
      dbg.reg_write_chk(ib_dbg_ops::RegGpr0 + 16'(i), saved[i], $sformatf("restore x%0d", i));
    end
    dbg.reg_read_chk(16'h340, v, "mscratch");
    dbg.reg_write_chk(16'h340, $urandom, "mscratch");
    dbg.reg_write_chk(16'h305, img.sym("dbg_tvec"), "mtvec");
    dbg.reg_read_chk(16'h305, v, "mtvec");
    foreach (missing[i]) begin
      dbg.reg_read_chk(missing[i], v, "missing CSR");
      dbg.reg_write_chk(missing[i], $urandom, "missing CSR");
    end
    dbg.reg_write_chk(16'hF14, 32'h1, "mhartid (read-only)");
    dbg.reg_write_chk(16'hC00, 32'h1, "cycle (read-only)");
    dbg.reg_write_chk(16'hC02, 32'h1, "instret (read-only)");
    dbg.reg_read_chk(16'hF14, v, "mhartid");
    dbg.reg_read_chk(16'hF11, v, "mvendorid");
    dbg.reg_read_chk(16'h301, v, "misa");
    dbg.reg_read_chk(16'h300, v, "mstatus");
    dbg.reg_read_chk(ib_dbg_ops::RegDpc, v, "dpc");
    check(v == img.sym("dbg_sync2"), $sformatf("abstract dpc %h, DPC %h", v, img.sym("dbg_sync2")));
    dbg.resume_past(img.sym("dbg_sync2"), 1'b1, ctl);
    // sync3: counters with STOPCOUNT 0 and 1, then the CSRs MRET uses
    dbg.wait_sync(img, "dbg_sync3", ok);
    if (!ok) return;
    counters(dbg, 1'b0);
    ctl |= ib_dbg_ops::StopCount;
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl);
    counters(dbg, 1'b1);
    dbg.reg_write_chk(16'h341, img.sym("dbg_mret_to"), "mepc");
    dbg.reg_write_chk(16'h300, 32'h0000_1880, "mstatus");
    dbg.reg_write_chk(16'hB02, $urandom, "minstret");
    dbg.reg_write_chk(16'hB00, 32'h8000_0000 | $urandom, "mcycle");
    dbg.reg_read_chk(16'h341, v, "mepc");
    dbg.reg_read_chk(16'h300, v, "mstatus");
    dbg.reg_read_chk(16'hB02, v, "minstret");
    dbg.reg_read_chk(16'hB00, v, "mcycle");
    dbg.resume_past(img.sym("dbg_sync3"), 1'b0, ctl);
    // sync4: the exit code through a0
    dbg.wait_sync(img, "dbg_sync4", ok);
    if (!ok) return;
    read_all_gprs(dbg, "sync4", now);
    dbg.reg_write_chk(ib_dbg_ops::RegGpr0 + 16'd10, 32'h0, "a0");
    dbg.resume_past(img.sym("dbg_sync4"), 1'b1, ctl);
    run_program(max_cycles - 10_000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    note($sformatf("%0d instructions in %0d cycles", env.sb.n_insn, cycle()));
  endtask

endclass : ib_test_dbg_regacc
