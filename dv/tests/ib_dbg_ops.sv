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
  // Causes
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
    apb.drv.transfer(x);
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
        if (probe.retire[1].kind != ib_pkg::RET_NONE) begin
          n_rec++;
          last_rec = probe.retire[1];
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
