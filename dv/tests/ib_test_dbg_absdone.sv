// ib_test_dbg_absdone: completion of abstract memory writes (run-control debug chapter, Abstract
// commands, Rules: BUSY falls when the memory access has been performed; coherent interface
// chapter, rule 6: a store is performed once it is written to a unique line or has its B), under
// the program dbg_absdone (it waits in a loop on a DTCM flag, running from the ITCM) with the
// reference-model scoreboard. The AXI memory answers B BLat cycles after the last W and the
// first R beat ReadLat cycles after AR. Steps:
//  1. DCTRL.HALTREQ; the core halts in the loop (DPC = the model's pc);
//  2. abstract CSR write mcachectl = 1 (D-cache disabled, I-cache enabled);
//  3. abstract word write of DataNc at AddrNc (AXI memory: an uncached posted store); ABSSTATUS
//     read until BUSY is 0;
//  4. abstract CSR write mcachectl = 3 (D-cache enabled);
//  5. abstract word write of DataMiss at AddrMiss (a line not in the D-cache: the store waits
//     for its write-allocate refill); ABSSTATUS read until BUSY is 0;
//  6. abstract reads of both words; dbg_go = 1 by an abstract write; resume.
// A monitor of the data master's AXI channels (this test's own, on the bus interface) records
// the store's AW, last W and B (step 3) and the refill's AR and last R beat (step 5); a monitor
// of ABSSTATUS.BUSY on the probe records where it falls. Checks: step 3: BUSY falls after the
// store's B and no ABSSTATUS read returns BUSY 0 before it; the AXI memory model holds DataNc
// when BUSY reads 0; step 5: BUSY falls after the refill's last R beat and no read returns
// BUSY 0 before it; every command ends with ERR 0; the abstract reads of step 6 return the
// written words; the program's loads of both words after the resume (scoreboard and the
// program's own checks) and its exit code 0.
class ib_test_dbg_absdone extends ib_test_base;

  localparam bit [31:0] AddrNc = 32'h8000_7010;
  localparam bit [31:0] DataNc = 32'h5A5A_1234;
  localparam bit [31:0] AddrMiss = 32'h8000_7404;
  localparam bit [31:0] DataMiss = 32'h0BAD_CAFE;
  localparam bit [31:0] LineMask = ~32'h1f;
  localparam bit [31:0] InitWord = 32'h5000_0000;  // initial word at a + o: InitWord + o
  localparam bit [15:0] CsrMcachectl = 16'h07C0;
  localparam bit [31:0] IcOnly = 32'h1;  // mcachectl IC_EN
  localparam bit [31:0] IcDc = 32'h3;  // mcachectl IC_EN and DC_EN
  localparam int unsigned BLat = 300;
  localparam int unsigned ReadLat = 300;
  localparam int unsigned MaxPolls = 400;

  ib_dbg_ops dbg;
  // Data master events (cycles of the handshakes; 0: not seen since the monitor was cleared)
  longint unsigned aw_cyc;
  longint unsigned wl_cyc;
  longint unsigned b_cyc;
  longint unsigned ar_cyc;
  longint unsigned rl_cyc;
  bit [3:0] aw_id;
  bit [3:0] ar_id;
  longint unsigned busy_fall;  // the last cycle BUSY was seen falling

  function new(ib_tb_vifs vifs);
    super.new("dbg_absdone", vifs);
    max_cycles = 200_000;
  endfunction

  function void configure();
    env.axi_d.cfg.lat_min      = ReadLat;
    env.axi_d.cfg.lat_max      = ReadLat;
    env.axi_d.cfg.b_lat_min    = BLat;
    env.axi_d.cfg.b_lat_max    = BLat;
    env.axi_d.cfg.ar_ready_pct = 100;
    env.axi_d.cfg.aw_ready_pct = 100;
    env.axi_d.cfg.w_ready_pct  = 100;
    env.axi_d.cfg.r_gap_pct    = 0;
    env.axi_d.cfg.stall_pct    = 0;
  endfunction

  // The store to AddrNc (AW, last W, B of its ID) and the refill of AddrMiss's line (AR, last R
  // beat of its ID), first occurrence of each.
  task watch_bus();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.axi_d.awvalid === 1'b1 && vifs.axi_d.awready === 1'b1 && aw_cyc == 0 &&
          (vifs.axi_d.awaddr & ~32'h3) == AddrNc) begin
        aw_cyc = cycle();
        aw_id  = vifs.axi_d.awid;
      end
      if (vifs.axi_d.wvalid === 1'b1 && vifs.axi_d.wready === 1'b1 &&
          vifs.axi_d.wlast === 1'b1 && aw_cyc != 0 && wl_cyc == 0)
        wl_cyc = cycle();
      if (vifs.axi_d.bvalid === 1'b1 && vifs.axi_d.bready === 1'b1 && wl_cyc != 0 &&
          b_cyc == 0 && vifs.axi_d.bid == aw_id)
        b_cyc = cycle();
      if (vifs.axi_d.arvalid === 1'b1 && vifs.axi_d.arready === 1'b1 && ar_cyc == 0 &&
          (vifs.axi_d.araddr & LineMask) == (AddrMiss & LineMask)) begin
        ar_cyc = cycle();
        ar_id  = vifs.axi_d.arid;
      end
      if (vifs.axi_d.rvalid === 1'b1 && vifs.axi_d.rready === 1'b1 &&
          vifs.axi_d.rlast === 1'b1 && ar_cyc != 0 && rl_cyc == 0 && vifs.axi_d.rid == ar_id)
        rl_cyc = cycle();
    end
  endtask

  task watch_busy();
    bit prev = 1'b0;
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.dbg_abs_busy !== 1'b1 && prev) busy_fall = cycle();
      prev = vifs.probe.dbg_abs_busy === 1'b1;
    end
  endtask

  // A line of AXI memory with known words, in the memory model and the reference model.
  function void init_line(bit [31:0] line);
    for (bit [31:0] o = 0; o < 32; o += 4) begin
      bit [31:0] w = InitWord + (line & 32'hffff) + o;
      env.ext_mem.write32(line + o, w);
      for (int b = 0; b < 4; b++) ib_ref_dpi_pkg::ib_ref_mem_write8(line + o + b, w[8*b+:8]);
    end
  endfunction

  // Abstract word write (ABSCMD 0x1005_0000) of data at addr, ABSSTATUS read until BUSY is 0:
  // returns the cycle the ABSCMD write ended, the cycle the read that returned BUSY 0 ended and
  // the number of reads. ERR must be 0; the model takes the write.
  task abs_write(bit [31:0] addr, bit [31:0] data, string what, output longint unsigned t_cmd,
                 output longint unsigned t_rd0, output int unsigned polls);
    bit [31:0] st;
    int        exp_err = ib_ref_dpi_pkg::ib_ref_dbg_mem_write(addr, 4, data);
    dbg.wr_ok(ib_dbg_ops::AbsAddr, addr);
    dbg.wr_ok(ib_dbg_ops::AbsData0, data);
    busy_fall = 0;
    dbg.wr_ok(ib_dbg_ops::AbsCmd, ib_dbg_ops::cmd_mem(1'b1, 2, 1'b0));
    t_cmd = cycle();
    polls = 0;
    do begin
      dbg.rd_ok(ib_dbg_ops::AbsStatus, st);
      polls++;
    end while (st[ib_dbg_ops::AbsBusy] && polls < MaxPolls);
    t_rd0 = cycle();
    check(!st[ib_dbg_ops::AbsBusy], $sformatf(
          "%s: write %h still busy after %0d ABSSTATUS reads", what, addr, polls));
    check(st[ib_dbg_ops::AbsErrLsb+:3] == 0 && exp_err == 0, $sformatf(
          "%s: write %h = %h: ERR %0d (model %0d)",
          what,
          addr,
          data,
          st[ib_dbg_ops::AbsErrLsb+:3],
          exp_err
          ));
  endtask

  task abs_read_chk(bit [31:0] addr, bit [31:0] exp, string what);
    bit [ 2:0] err;
    bit [31:0] v;
    dbg.mem_access(1'b0, addr, 2, 32'h0, v, err);
    check(err == 0 && v == exp, $sformatf(
          "%s: abstract read %h at cycle %0d: %h ERR %0d, %h written",
          what,
          addr,
          cycle(),
          v,
          err,
          exp
          ));
  endtask

  // Step 3: the uncached posted store is performed at its B.
  task step_nc();
    longint unsigned        t_cmd;
    longint unsigned        t_rd0;
    int unsigned            polls;
    bit              [31:0] mem;
    aw_cyc = 0;
    wl_cyc = 0;
    b_cyc  = 0;
    abs_write(AddrNc, DataNc, "D-cache disabled", t_cmd, t_rd0, polls);
    mem = env.ext_mem.read32(AddrNc);
    // The B's cycle for the report, also when it comes after BUSY read 0.
    for (int unsigned i = 0; i < 2 * BLat && b_cyc == 0; i++) clks(1);
    note($sformatf(
         {
           "D-cache disabled: ABSCMD written at %0d, AW at %0d, last W at %0d, B at %0d; ",
           "BUSY fell at %0d, read 0 at %0d (read %0d of ABSSTATUS)"
         },
         t_cmd,
         aw_cyc,
         wl_cyc,
         b_cyc,
         busy_fall,
         t_rd0,
         polls
         ));
    check(aw_cyc != 0, $sformatf(
          "D-cache disabled: no AW of the store to %h by cycle %0d", AddrNc, cycle()));
    check(b_cyc != 0 && b_cyc < t_rd0, $sformatf(
          "D-cache disabled: BUSY read 0 at cycle %0d before the store's B (B at %0d, AW at %0d)",
          t_rd0,
          b_cyc,
          aw_cyc
          ));
    check(b_cyc != 0 && busy_fall > b_cyc, $sformatf(
          "D-cache disabled: BUSY fell at cycle %0d, not after the store's B (B at %0d)",
          busy_fall,
          b_cyc
          ));
    check(mem == DataNc, $sformatf(
          "D-cache disabled: AXI memory %h holds %h when BUSY reads 0, %h written",
          AddrNc,
          mem,
          DataNc
          ));
  endtask

  // Step 5: the store to a missing line is performed once its refill has written the line.
  task step_miss();
    longint unsigned t_cmd;
    longint unsigned t_rd0;
    int unsigned     polls;
    ar_cyc = 0;
    rl_cyc = 0;
    abs_write(AddrMiss, DataMiss, "D-cache enabled, missing line", t_cmd, t_rd0, polls);
    for (int unsigned i = 0; i < 2 * ReadLat && rl_cyc == 0; i++) clks(1);
    note($sformatf(
         {
           "D-cache enabled, missing line: ABSCMD written at %0d, refill AR at %0d, last R ",
           "beat at %0d; BUSY fell at %0d, read 0 at %0d (read %0d of ABSSTATUS)"
         },
         t_cmd,
         ar_cyc,
         rl_cyc,
         busy_fall,
         t_rd0,
         polls
         ));
    check(ar_cyc != 0, $sformatf(
          "D-cache enabled: no refill read of line %h by cycle %0d", AddrMiss & LineMask, cycle()));
    check(rl_cyc != 0 && rl_cyc < t_rd0, $sformatf(
          {
            "D-cache enabled: BUSY read 0 at cycle %0d before the refill's last R beat ",
            "(AR at %0d, last R at %0d)"
          },
          t_rd0,
          ar_cyc,
          rl_cyc
          ));
    check(rl_cyc != 0 && busy_fall > rl_cyc, $sformatf(
          "D-cache enabled: BUSY fell at cycle %0d, not after the refill's last R beat (at %0d)",
          busy_fall,
          rl_cyc
          ));
  endtask

  task body();
    ib_mem_image        img;
    int                 code;
    bit                 ok;
    bit          [31:0] st;
    bit          [31:0] dpc;
    bit          [31:0] go;
    bit          [31:0] loop;
    bit          [31:0] pc;
    reset_dut();
    img = load_program("dbg_absdone");
    if (errors.size() != 0) return;
    go = img.sym("dbg_go");
    init_line(AddrNc & LineMask);
    init_line(AddrMiss & LineMask);
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
      watch_bus();
      watch_busy();
    join_none
    start_fetch();
    // Step 1: halt in the loop (after it has run a while).
    while (env.sb.n_insn < 200 && cycle() < 20_000) clks(16);
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::HaltReq);
    dbg.wait_halted(64, 1'b0, st, ok);
    if (!ok) begin
      fail("the core did not halt within 64 DSTATUS reads");
      return;
    end
    dbg.rd_ok(ib_dbg_ops::Dpc, dpc);
    loop = img.sym("dbg_wait");
    pc   = ib_ref_dpi_pkg::ib_ref_get_pc();
    check(dpc == pc && dpc >= loop && dpc < loop + 8, $sformatf(
          "halted: DPC %h, model pc %h, the loop at %h", dpc, pc, loop));
    // Steps 2 to 5.
    dbg.reg_write_chk(CsrMcachectl, IcOnly, "D-cache disable:");
    step_nc();
    dbg.reg_write_chk(CsrMcachectl, IcDc, "D-cache enable:");
    step_miss();
    // Step 6: the same core reads both words; the program goes on.
    abs_read_chk(AddrMiss, DataMiss, "after the write to a missing line");
    abs_read_chk(AddrNc, DataNc, "after the uncached write");
    check(ib_ref_dpi_pkg::ib_ref_dbg_mem_write(go, 4, 32'h1) == 0, "model: write of dbg_go");
    begin
      bit [ 2:0] err;
      bit [31:0] unused;
      dbg.mem_access(1'b1, go, 2, 32'h1, unused, err);
      check(err == 0, $sformatf("abstract write of dbg_go (%h): ERR %0d", go, err));
    end
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
    dbg.rd_ok(ib_dbg_ops::Dstatus, st);
    check(st[ib_dbg_ops::StResumeAck], $sformatf("DSTATUS %h after the resume: no RESUMEACK", st));
    if (errors.size() != 0) return;
    run_program(100_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d", code));
    note($sformatf("%0d instructions in %0d cycles", env.sb.n_insn, cycle()));
  endtask

endclass : ib_test_dbg_absdone
