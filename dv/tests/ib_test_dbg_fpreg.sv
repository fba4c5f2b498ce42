// ib_test_dbg_fpreg: abstract access to the FP registers (REGNO 0x1020 + n) and fcsr (0x001 to
// 0x003) under the program fp_dbgreg with the reference-model scoreboard (floating-point and
// run-control debug chapters). At each EBREAK halt the test accesses the registers, checks
// every ERR and every read against the model (which takes every accepted write), moves DPC past
// the EBREAK and resumes; the program uses what was written (see fp_dbgreg.S):
//  * fsync1: FS Off: FP register and fcsr reads and writes are ERR 3 and change nothing; FS set
//    to Initial by an abstract write of mstatus; f0 .. f31 written with special and random
//    values, fcsr with frm = RDN and NX, and read back; mstatus read (FS Dirty);
//  * fsync2: every FP register and fcsr read (the program's stores, its fcsr read and an FADD
//    with dynamic rounding are checked by the model); f6 and f7 written;
//  * fsync3: f8 (the product) read; FS Off again, FP accesses ERR 3; a0 = 0, the exit code.
// Only with the FP unit (ftl).
class ib_test_dbg_fpreg extends ib_test_base;

  function new(ib_tb_vifs vifs);
    super.new("dbg_fpreg", vifs);
    max_cycles = 300_000;
  endfunction

  task read_all_fprs(ib_dbg_ops dbg, string what);
    bit [31:0] v;
    for (int i = 0; i < 32; i++) begin
      dbg.reg_read_chk(ib_dbg_ops::RegFpr0 + 16'(i), v, $sformatf("%s f%0d", what, i));
    end
  endtask

  // FP register n and fcsr: ERR 3 expected (FS Off); the model agrees and nothing changes.
  task fp_off_access(ib_dbg_ops dbg, int unsigned n, string what);
    bit [31:0] v;
    bit [ 2:0] err;
    dbg.reg_write_chk(ib_dbg_ops::RegFpr0 + 16'(n), $urandom, {what, " FP write"});
    dbg.reg_read_chk(ib_dbg_ops::RegFpr0 + 16'(n), v, {what, " FP read"});
    dbg.reg_write_chk(16'h003, 32'h1f, {what, " fcsr write"});
    dbg.reg_read_chk(16'h001, v, {what, " fflags read"});
    dbg.reg_read(ib_dbg_ops::RegFpr0 + 16'(n), v, err);
    check(err == 3'd3, $sformatf("%s: FP register read with FS Off: ERR %0d, 3 expected", what, err
          ));
  endtask

  task body();
    ib_dbg_ops dbg;
    ib_mem_image img;
    int code;
    bit ok;
    bit [31:0] v;
    bit [31:0] ms;
    bit [31:0] ctl = ib_dbg_ops::EbreakM;
    bit [31:0] specials[8] = '{
        32'h7f80_0001,
        32'h7fc0_0000,
        32'hff80_0000,
        32'h0000_0001,
        32'h8000_0000,
        32'h7f7f_ffff,
        32'h3f80_0000,
        32'h4000_0000
    };
    if (!env.fp_iface || !env.cfg.HasFpu) begin
      fail("the DUT has no FP unit with its retirement interface (ftl with HasFpu only)");
      return;
    end
    reset_dut();
    img = load_program("fp_dbgreg");
    if (errors.size() != 0) return;
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
    join_none
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl);
    start_fetch();
    // fsync1
    dbg.wait_sync(img, "dbg_fsync1", ok);
    if (!ok) return;
    fp_off_access(dbg, 3, "fsync1");
    dbg.reg_read_chk(16'h300, ms, "mstatus");
    dbg.reg_write_chk(16'h300, (ms & ~32'h6000) | 32'h2000, "mstatus FS = Initial");
    for (int i = 0; i < 32; i++) begin
      dbg.reg_write_chk(ib_dbg_ops::RegFpr0 + 16'(i), i < 8 ? specials[i] : $urandom, $sformatf(
                        "f%0d", i));
    end
    // f1 + f2 in RDN: f1 = 1.0 + 2^-23 * k, f2 = a small value so that the sum is inexact
    dbg.reg_write_chk(ib_dbg_ops::RegFpr0 + 16'd1, 32'h3f80_0001, "f1");
    dbg.reg_write_chk(ib_dbg_ops::RegFpr0 + 16'd2, 32'h3380_0001, "f2");
    dbg.reg_write_chk(16'h003, (32'd2 << 5) | 32'h1, "fcsr");
    read_all_fprs(dbg, "fsync1 written");
    dbg.reg_read_chk(16'h003, v, "fcsr");
    dbg.reg_read_chk(16'h002, v, "frm");
    check(v == 2, $sformatf("frm %0d after the fcsr write, 2 expected", v));
    dbg.reg_read_chk(16'h300, ms, "mstatus after the writes");
    check(ms[14:13] == 2'b11 && ms[31], $sformatf("mstatus %h: FS Dirty and SD expected", ms));
    dbg.resume_past(img.sym("dbg_fsync1"), 1'b0, ctl);
    // fsync2
    dbg.wait_sync(img, "dbg_fsync2", ok);
    if (!ok) return;
    read_all_fprs(dbg, "fsync2");
    dbg.reg_read_chk(16'h001, v, "fflags");
    dbg.reg_read_chk(16'h003, v, "fcsr");
    dbg.reg_write_chk(ib_dbg_ops::RegFpr0 + 16'd6, 32'h4040_0000, "f6");
    dbg.reg_write_chk(ib_dbg_ops::RegFpr0 + 16'd7, 32'hc0a0_0000, "f7");
    dbg.resume_past(img.sym("dbg_fsync2"), 1'b1, ctl);
    // fsync3
    dbg.wait_sync(img, "dbg_fsync3", ok);
    if (!ok) return;
    dbg.reg_read_chk(ib_dbg_ops::RegFpr0 + 16'd8, v, "f8");
    check(v == 32'hc170_0000, $sformatf("f8 = 3 * -5: %h, c1700000 expected", v));
    dbg.reg_read_chk(16'h300, ms, "mstatus");
    dbg.reg_write_chk(16'h300, ms & ~32'h6000, "mstatus FS = Off");
    fp_off_access(dbg, 8, "fsync3");
    dbg.reg_write_chk(ib_dbg_ops::RegGpr0 + 16'd10, 32'h0, "a0");
    dbg.resume_past(img.sym("dbg_fsync3"), 1'b0, ctl);
    run_program(100_000, code);
    check(code == 0, $sformatf("exit code %0d", code));
  endtask

endclass : ib_test_dbg_fpreg
