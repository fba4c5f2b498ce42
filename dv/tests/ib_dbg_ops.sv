// ib_dbg_ops: debugger operations of the debug tests over the APB agent, with the register map
// of the run-control debug chapter typed in from the specification (offsets, DCTRL and DSTATUS
// fields, causes). Every access must complete within the driver's bound; ok-variants also
// require PSLVERR low. A retirement monitor on the probe interface counts retirement records,
// keeps the next PC of the last one, flags a record while the core has been halted for more
// than a cycle, and measures the halt latency (halt request of the debug registers to core
// halted) and the resume latency (resume request to the first retirement record), in core
// cycles.
class ib_dbg_ops;

  // Register map (run-control debug chapter, register map)
  localparam bit [11:0] Dctrl = 12'h000;
  localparam bit [11:0] Dstatus = 12'h004;
  localparam bit [11:0] Dpc = 12'h008;
  localparam bit [11:0] Did = 12'h00C;
  localparam bit [31:0] DidValue = 32'h4942_0001;
  // DCTRL bits
  localparam bit [31:0] HaltReq = 32'h1 << 0;
  localparam bit [31:0] ResumeReq = 32'h1 << 1;
  localparam bit [31:0] Step = 32'h1 << 2;
  localparam bit [31:0] StepIe = 32'h1 << 3;
  localparam bit [31:0] HaltReset = 32'h1 << 4;
  localparam bit [31:0] AckHaveReset = 32'h1 << 5;
  localparam bit [31:0] StopCount = 32'h1 << 6;
  localparam bit [31:0] EbreakM = 32'h1 << 8;
  localparam bit [31:0] EbreakU = 32'h1 << 9;
  // DSTATUS bits and fields
  localparam int unsigned StHalted = 0;
  localparam int unsigned StRunning = 1;
  localparam int unsigned StHaveReset = 2;
  localparam int unsigned StResumeAck = 3;
  localparam int unsigned StCauseLsb = 8;
  localparam int unsigned StPrvLsb = 12;
  // Abstract commands and triggers (run-control debug chapter, Abstract commands, Triggers)
  localparam bit [11:0] AbsCmd = 12'h010;
  localparam bit [11:0] AbsData0 = 12'h014;
  localparam bit [11:0] AbsAddr = 12'h018;
  localparam bit [11:0] AbsStatus = 12'h01C;
  localparam bit [11:0] Tctrl0 = 12'h040;  // TCTRLn at 0x040 + 8n, TADDRn at 0x044 + 8n
  localparam int unsigned AbsTypeLsb = 28;
  localparam bit [31:0] AbsPostInc = 32'h1 << 19;
  localparam int unsigned AbsSizeLsb = 17;
  localparam bit [31:0] AbsWrite = 32'h1 << 16;
  localparam bit [15:0] RegGpr0 = 16'h1000;  // REGNO of x0; CSRs at their numbers
  localparam bit [15:0] RegFpr0 = 16'h1020;  // REGNO of f0 (with the FP unit; floating-point chapter)
  localparam bit [15:0] RegDpc = 16'h07B1;
  localparam int unsigned AbsBusy = 0;
  localparam int unsigned AbsErrLsb = 8;
  localparam bit [31:0] AbsErrClear = 32'h7 << 8;
  localparam bit [2:0] ErrNone = 3'd0;
  localparam bit [2:0] ErrNotHalted = 3'd1;
  localparam bit [2:0] ErrBusy = 3'd2;
  localparam bit [2:0] ErrException = 3'd3;
  localparam bit [2:0] ErrBus = 3'd4;
  localparam bit [2:0] ErrUnsupported = 3'd5;
  // TCTRLn fields
  localparam bit [31:0] TrigExec = 32'h1 << 0;
  localparam bit [31:0] TrigLoad = 32'h1 << 1;
  localparam bit [31:0] TrigStore = 32'h1 << 2;
  localparam bit [31:0] TrigM = 32'h1 << 3;
  localparam bit [31:0] TrigU = 32'h1 << 4;
  localparam bit [31:0] TrigMask = 32'h1 << 5;  // MATCH 1
  localparam bit [31:0] TrigGe = 32'h2 << 5;  // MATCH 2
  localparam bit [31:0] TrigLt = 32'h3 << 5;  // MATCH 3
  localparam bit [31:0] TrigChain = 32'h1 << 7;
  localparam bit [31:0] TrigHalt = 32'h1 << 8;  // ACTION 1
  localparam bit [31:0] TrigHit = 32'h1 << 9;
  // Causes
  localparam bit [2:0] CauseTrigger = 3'd2;
  localparam bit [2:0] CauseEbreak = 3'd1;
  localparam bit [2:0] CauseHaltReq = 3'd3;
  localparam bit [2:0] CauseStep = 3'd4;
  localparam bit [2:0] CauseResetHalt = 3'd5;

  ib_test_base                    t;
  ib_apb_pkg::ib_apb_agent        apb;
  virtual ib_probe_if             probe;

  // Retirement monitor
  longint unsigned                n_rec;  // retirement records (both slots)
  bit                      [31:0] last_next_pc;
  ib_pkg::ib_retire_t             last_rec;
  int unsigned                    halt_lat                                  [$];
  int unsigned                    resume_lat                                [$];
  int unsigned                    n_halts;
  // GPRs written by a retired instruction since the core reset (the others hold the random
  // values of the register file: their reset value is not specified)
  bit                      [31:0] gpr_written;

  bit                             apb_busy;

  function new(ib_test_base t, ib_apb_pkg::ib_apb_agent apb, virtual ib_probe_if probe);
    this.t     = t;
    this.apb   = apb;
    this.probe = probe;
  endfunction

  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit err);
    ib_apb_pkg::ib_apb_txn x = new();
    x.write = write;
    x.addr  = addr;
    x.wdata = wdata;
    x.strb  = strb;
    // Processes of one test may share the port (trace read-out beside halts): one transfer at
    // a time (no process switch between the wait and the set).
    wait (!apb_busy);
    apb_busy = 1'b1;
    apb.drv.transfer(x);
    apb_busy = 1'b0;
    t.check(!x.timed_out, $sformatf("APB %s: no PREADY", x.sprint()));
    rdata = x.rdata;
    err   = x.slverr;
  endtask

  // After a reset the core-up flag reaches the debug domain through the reset and flag
  // synchronizers (run-control debug chapter): wait 8 debug cycles.
  task settle();
    wait (apb.drv.vif.presetn === 1'b1);
    repeat (8) @(posedge apb.drv.vif.pclk);
  endtask

  task wr(bit [11:0] addr, bit [31:0] data, output bit err);
    bit [31:0] unused;
    access (1'b1, addr, data, 4'hf, unused, err);
  endtask

  task rd(bit [11:0] addr, output bit [31:0] data, output bit err);
    access (1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  task wr_ok(bit [11:0] addr, bit [31:0] data);
    bit err;
    wr(addr, data, err);
    t.check(!err, $sformatf("APB write %h = %h: PSLVERR", addr, data));
  endtask

  task rd_ok(bit [11:0] addr, output bit [31:0] data);
    bit err;
    rd(addr, data, err);
    t.check(!err, $sformatf("APB read %h: PSLVERR", addr));
  endtask

  // Polls DSTATUS until HALTED (and RESUMEACK when need_ack) or max_polls reads.
  task wait_halted(int unsigned max_polls, bit need_ack, output bit [31:0] st, output bit ok);
    ok = 1'b0;
    for (int unsigned i = 0; i < max_polls; i++) begin
      rd_ok(Dstatus, st);
      if (st[StHalted] && (!need_ack || st[StResumeAck])) begin
        ok = 1'b1;
        return;
      end
    end
  endtask

  // ABSCMD of a register access (REGNO: CSR number, or RegGpr0 + n) and of a memory access
  // (size_log2 0 byte, 1 halfword, 2 word).
  static function bit [31:0] cmd_reg(bit write, bit [15:0] regno);
    return (write ? AbsWrite : 32'h0) | 32'(regno);
  endfunction

  static function bit [31:0] cmd_mem(bit write, int unsigned size_log2, bit postinc);
    return (32'h1 << AbsTypeLsb) | (postinc ? AbsPostInc : 32'h0) |
        (32'(size_log2 & 3) << AbsSizeLsb) | (write ? AbsWrite : 32'h0);
  endfunction

  // Writes ABSCMD and polls ABSSTATUS until BUSY = 0 (at most max_polls reads); returns ERR.
  // A command still busy after max_polls reads fails the test ("never a hang").
  task abs_run(bit [31:0] cmd, output bit [2:0] err, input int unsigned max_polls = 200);
    bit [31:0] st;
    wr_ok(AbsCmd, cmd);
    for (int unsigned i = 0; i < max_polls; i++) begin
      rd_ok(AbsStatus, st);
      if (!st[AbsBusy]) begin
        err = st[AbsErrLsb+:3];
        return;
      end
    end
    t.fail($sformatf("abstract command %h still busy after %0d ABSSTATUS reads", cmd, max_polls));
    err = st[AbsErrLsb+:3];
  endtask

  task abs_err(output bit [2:0] err);
    bit [31:0] st;
    rd_ok(AbsStatus, st);
    err = st[AbsErrLsb+:3];
  endtask

  // Clears ERR (W1C) and checks that it reads 0.
  task abs_clear();
    bit [2:0] err;
    wr_ok(AbsStatus, AbsErrClear);
    abs_err(err);
    t.check(err == ErrNone, $sformatf("ABSSTATUS.ERR %0d after the W1C clear", err));
  endtask

  // Register access; ERR is cleared again after an error.
  task reg_read(bit [15:0] regno, output bit [31:0] v, output bit [2:0] err);
    abs_run(cmd_reg(1'b0, regno), err);
    rd_ok(AbsData0, v);
    if (err != ErrNone) abs_clear();
  endtask

  task reg_write(bit [15:0] regno, bit [31:0] v, output bit [2:0] err);
    wr_ok(AbsData0, v);
    abs_run(cmd_reg(1'b1, regno), err);
    if (err != ErrNone) abs_clear();
  endtask

  // Checked register access: ERR must be the one the model (or, for REGNO ranges, the
  // specification) expects; a write the model accepts is applied to it, a read is compared
  // with it. GPR x0 reads 0 and ignores writes.
  task reg_write_chk(bit [15:0] regno, bit [31:0] v, input string what = "");
    bit [2:0] err;
    bit [2:0] exp;
    if (regno >= RegGpr0 && regno < RegGpr0 + 16'd32) begin
      exp = ErrNone;
    end else if (regno >= RegFpr0 && regno < RegFpr0 + 16'd32 &&
                 ib_ref_dpi_pkg::ib_ref_has_fpu() != 0) begin
      exp = 3'(ib_ref_dpi_pkg::ib_ref_dbg_write_fpr(32'(regno - RegFpr0), v));
    end else if (regno >= 16'h1000) begin
      exp = ErrUnsupported;
    end else begin
      exp = 3'(ib_ref_dpi_pkg::ib_ref_dbg_csr_write(32'(regno), v));
    end
    reg_write(regno, v, err);
    t.check(err == exp, $sformatf(
            "%s register write %h = %h: ERR %0d, expected %0d", what, regno, v, err, exp));
    if (err == ErrNone && regno >= RegGpr0 && regno < RegGpr0 + 16'd32) begin
      ib_ref_dpi_pkg::ib_ref_dbg_write_gpr(32'(regno - RegGpr0), v);
    end
  endtask

  task reg_read_chk(bit [15:0] regno, output bit [31:0] v, input string what = "");
    bit          [2:0] err;
    bit          [2:0] exp_err;
    int unsigned       exp;
    int unsigned       ok = 1;
    reg_read(regno, v, err);
    if (regno >= RegGpr0 && regno < RegGpr0 + 16'd32) begin
      exp_err = ErrNone;
      exp     = ib_ref_dpi_pkg::ib_ref_get_reg(32'(regno - RegGpr0));
    end else if (regno >= RegFpr0 && regno < RegFpr0 + 16'd32 &&
                 ib_ref_dpi_pkg::ib_ref_has_fpu() != 0) begin
      exp_err = 3'(ib_ref_dpi_pkg::ib_ref_dbg_read_fpr(32'(regno - RegFpr0), exp));
    end else if (regno >= 16'h1000) begin
      exp_err = ErrUnsupported;
      exp     = 0;
    end else begin
      exp_err = 3'(ib_ref_dpi_pkg::ib_ref_dbg_csr_read(32'(regno), v, exp, ok));
    end
    t.check(err == exp_err, $sformatf(
            "%s register read %h: ERR %0d, expected %0d", what, regno, err, exp_err));
    if (err == ErrNone && exp_err == ErrNone) begin
      t.check(ok != 0, $sformatf("%s: %s", what, ib_ref_dpi_pkg::ib_ref_last_error()));
      t.check(v == exp, $sformatf("%s register read %h: %h, expected %h", what, regno, v, exp));
    end
  endtask

  // Memory access of 1 << size_log2 bytes at addr (ABSADDR written first); ERR cleared after
  // an error.
  task mem_access(bit write, bit [31:0] addr, int unsigned size_log2, bit [31:0] wdata,
                  output bit [31:0] rdata, output bit [2:0] err, input bit postinc = 1'b0);
    wr_ok(AbsAddr, addr);
    if (write) wr_ok(AbsData0, wdata);
    abs_run(cmd_mem(write, size_log2, postinc), err);
    rdata = 32'h0;
    if (!write) rd_ok(AbsData0, rdata);
    if (err != ErrNone) abs_clear();
  endtask

  // Trigger n: TCTRLn and TADDRn over APB, and the same to the model.
  task trig_set(int unsigned n, bit [31:0] ctrl, bit [31:0] addr);
    wr_ok(Tctrl0 + 12'(8 * n) + 12'h4, addr);
    wr_ok(Tctrl0 + 12'(8 * n), ctrl);
    ib_ref_dpi_pkg::ib_ref_dbg_trigger_write(n, ctrl, addr);
  endtask

  // TCTRLn against the model (HIT included).
  task trig_chk(int unsigned n, input string what = "");
    bit [31:0] v;
    bit [31:0] exp = ib_ref_dpi_pkg::ib_ref_dbg_trigger_tctrl(n);
    rd_ok(Tctrl0 + 12'(8 * n), v);
    t.check(v == exp, $sformatf("%s TCTRL%0d %h, model %h", what, n, v, exp));
  endtask

  // Program synchronization by EBREAK with DCTRL.EBREAKM: waits for the halt at symbol sym of
  // img (CAUSE = EBREAK, DPC = the symbol = the model's pc). Returns ok = 0 after a failure.
  task wait_sync(ib_mem_image img, string sym, output bit ok, input int unsigned max_polls = 4000);
    bit [31:0] st;
    bit [31:0] v;
    bit [31:0] pc = img.sym(sym);
    wait_halted(max_polls, 1'b0, st, ok);
    if (!ok) begin
      t.fail($sformatf("no halt at %s (%h)", sym, pc));
      return;
    end
    rd_ok(Dpc, v);
    ok = cause(st) == CauseEbreak && v == pc && ib_ref_dpi_pkg::ib_ref_get_pc() == pc;
    t.check(ok, $sformatf(
            "halt at %s (%h): DSTATUS %h, DPC %h, model pc %h",
            sym,
            pc,
            st,
            v,
            ib_ref_dpi_pkg::ib_ref_get_pc()
            ));
  endtask

  // Moves DPC past the EBREAK or C.EBREAK at pc (its length from the model's memory) through
  // DPC, or through the abstract register access to dpc, tells the model and resumes; checks
  // RESUMEACK.
  task resume_past(bit [31:0] pc, bit via_abs, bit [31:0] dctrl);
    bit [31:0] st;
    bit [ 2:0] err;
    bit [31:0] next = pc + ((ib_ref_dpi_pkg::ib_ref_mem_read8(pc) & 8'h3) == 8'h3 ? 4 : 2);
    if (via_abs) begin
      reg_write(RegDpc, next, err);
      t.check(err == ErrNone, $sformatf("abstract write of dpc: ERR %0d", err));
    end else begin
      wr_ok(Dpc, next);
    end
    ib_ref_dpi_pkg::ib_ref_dbg_set_pc(next);
    wr_ok(Dctrl, dctrl | ResumeReq);
    rd_ok(Dstatus, st);
    t.check(st[StResumeAck], $sformatf("DSTATUS %h after the resume: no RESUMEACK", st));
  endtask

  // EBREAK (0x00100073) or C.EBREAK (0x9002) at addr of an image
  static function bit is_ebreak(ib_mem_image img, bit [31:0] addr);
    bit [31:0] w = img.read32(addr);
    return (w == 32'h0010_0073) || (w[15:0] == 16'h9002);
  endfunction

  static function bit [2:0] cause(bit [31:0] st);
    return st[StCauseLsb+:3];
  endfunction

  task monitor();
    bit              prev_req = 1'b0;
    bit              prev_res = 1'b0;
    bit              prev_halted = 1'b0;
    bit              wait_first = 1'b0;
    longint unsigned t_req = 0;
    longint unsigned t_res = 0;
    forever begin
      @(posedge probe.clk);
      if (probe.rst_n !== 1'b1) begin
        prev_req    = 1'b0;
        prev_res    = 1'b0;
        prev_halted = 1'b0;
        wait_first  = 1'b0;
        gpr_written = 32'h1;
        continue;
      end
      if (probe.dbg_halt_req === 1'b1 && !prev_req) t_req = probe.cycle;
      if (probe.dbg_halted === 1'b1 && !prev_halted) begin
        n_halts++;
        halt_lat.push_back(int'(probe.cycle - t_req));
      end
      if (probe.dbg_resume_req === 1'b1 && !prev_res) begin
        t_res      = probe.cycle;
        wait_first = 1'b1;
      end
      if (probe.retire[0].kind != ib_pkg::RET_NONE) begin
        if (probe.dbg_halted === 1'b1 && prev_halted) begin
          t.fail($sformatf("retirement record at pc %h while halted", probe.retire[0].pc));
        end
        if (wait_first) begin
          resume_lat.push_back(int'(probe.cycle - t_res));
          wait_first = 1'b0;
        end
        n_rec++;
        last_rec = probe.retire[0];
        if (probe.retire[0].rd_we === 1'b1) gpr_written[probe.retire[0].rd] = 1'b1;
        if (probe.retire[1].kind != ib_pkg::RET_NONE) begin
          n_rec++;
          last_rec = probe.retire[1];
          if (probe.retire[1].rd_we === 1'b1) gpr_written[probe.retire[1].rd] = 1'b1;
        end
        last_next_pc = last_rec.next_pc;
      end
      prev_req    = probe.dbg_halt_req === 1'b1;
      prev_res    = probe.dbg_resume_req === 1'b1;
      prev_halted = probe.dbg_halted === 1'b1;
    end
  endtask

  function string lat_summary(string what, int unsigned q[$]);
    int unsigned     mn = '1;
    int unsigned     mx = 0;
    longint unsigned sum = 0;
    if (q.size() == 0) return {what, ": none"};
    foreach (q[i]) begin
      if (q[i] < mn) mn = q[i];
      if (q[i] > mx) mx = q[i];
      sum += q[i];
    end
    return $sformatf(
        "%s latency (core cycles): min %0d mean %0d max %0d over %0d",
        what,
        mn,
        sum / q.size(),
        mx,
        q.size()
    );
  endfunction

endclass : ib_dbg_ops
