// ib_cl_dbg_abs: completion of abstract memory writes in the cluster (debug chapter, Abstract
// commands, Rules: BUSY falls when the access has been performed; coherent interface chapter,
// rule 6: a store is performed once it is written to a unique line or has its completion), for
// a program with the symbols cl_abs_ready (the DTCM word each core stores 1 to once it waits),
// cl_abs_go (the DTCM word it waits on), cl_abs_wait (the loop) and the lines cl_abs_mod
// (Modified in core 1), cl_abs_miss and cl_abs_nc (in no cache). Through the test's APB master
// (the core selected by dbg_paddr_i[12]), once both cores wait: HALTREQ to core 0 and core 1
// (each halts in the loop: DPC in it and equal to its model's pc), then through core 0:
//   A. a word write of ValMod to word 1 of cl_abs_mod (the store waits for a ReadUnique that
//      takes core 1's dirty line);
//   B. with the memory behind the L2 answering R SlowLat cycles after AR and B SlowLat cycles
//      after the last W: a word write of ValMiss to word 2 of cl_abs_miss (ReadUnique, L2 miss);
//   C. mcachectl = 1 (D-cache disabled), a word write of ValNc to word 3 of cl_abs_nc (a
//      WriteNoSnoop), mcachectl = 3;
// each followed by ABSSTATUS reads until BUSY is 0 and by core 1's abstract read of the word,
// which must return the written value (in A also word 0: core 1's own store). A monitor of core
// 0's D-side coherent channels records the request of the write's line and the last beat (or
// the completion) of its response; no ABSSTATUS read may end with BUSY 0 before that beat (A,
// B: the line written unique; C: the write's completion), and in B none before the last R beat
// of the L2's line read on its AXI master either. Scenario checks: in A a snoop of core 1 for
// the line answered with data, in B the L2's AXI read of the line, in C a WriteNoSnoop. Last,
// cl_abs_go = 1 through each core's command and RESUMEREQ to both; every command ERR 0 and
// every transfer without PSLVERR. Written from the debug chapter and the coherent interface
// chapter.
class ib_cl_dbg_abs;

  localparam bit [11:0] A_DCTRL = 12'h000, A_DSTATUS = 12'h004, A_DPC = 12'h008;
  localparam bit [11:0] A_ABSCMD = 12'h010, A_ABSDATA0 = 12'h014, A_ABSADDR = 12'h018;
  localparam bit [11:0] A_ABSSTATUS = 12'h01C;
  localparam bit [31:0] CmdMemWrWord = 32'h1005_0000;  // TYPE 1, SIZE 2, WRITE
  localparam bit [31:0] CmdMemRdWord = 32'h1004_0000;  // TYPE 1, SIZE 2
  localparam bit [31:0] CmdCsrWr = 32'h0001_0000;  // TYPE 0, WRITE, REGNO = the CSR
  localparam bit [15:0] CsrMcachectl = 16'h07C0;
  localparam bit [31:0] ValCore1 = 32'h1a5a_0001;  // core 1's store to word 0 of cl_abs_mod
  localparam bit [31:0] ValMod = 32'hd0a1_0001;
  localparam bit [31:0] ValMiss = 32'hd0b2_0002;
  localparam bit [31:0] ValNc = 32'hd0c3_0003;
  localparam int unsigned SlowLat = 300;
  localparam int unsigned MaxPolls = 400;
  localparam int unsigned WaitMax = 4 * SlowLat;

  virtual ib_cl_if vif;
  virtual ib_cl_mon_if mon;
  ib_axi_pkg::ib_axi_vif l2;  // the L2's AXI master
  ib_axi_mem_pkg::ib_axi_mem_agent mem;  // the memory behind it
  ib_apb_pkg::ib_apb_driver drv;
  bit en;
  bit [31:0] ready_addr;
  bit [31:0] go_addr;
  bit [31:0] wait_pc;
  bit [31:0] mod_line;
  bit [31:0] miss_line;
  bit [31:0] nc_line;
  int unsigned ready[2];
  bit done;
  bit failed;
  string fail_msg;
  string errs[$];
  int unsigned n_xfer;
  // Events of the write being watched (cycles; 0: not seen): core 0's request of the line, the
  // last beat or completion of its response, a snoop of core 1 for the line answered with data,
  // the L2's AXI read of the line and its last R beat.
  bit [31:0] watch_line;
  longint unsigned req_cyc;
  bit [3:0] req_op;
  bit [3:0] req_id;
  longint unsigned rsp_cyc;
  longint unsigned snp_cyc;
  bit snp_data;
  longint unsigned ar_cyc;
  bit [3:0] ar_id;
  longint unsigned rl_cyc;

  function new(virtual ib_cl_if vif, virtual ib_apb_if apb_vif, virtual ib_cl_mon_if mon,
               ib_axi_pkg::ib_axi_vif l2);
    this.vif = vif;
    this.mon = mon;
    this.l2  = l2;
    drv      = new("cl_dbg_abs", apb_vif);
  endfunction

  function void configure(ib_mem_image img, ib_axi_mem_pkg::ib_axi_mem_agent mem);
    if (!img.has_sym("cl_abs_ready")) return;
    en         = 1'b1;
    this.mem   = mem;
    ready_addr = img.sym("cl_abs_ready");
    go_addr    = img.sym("cl_abs_go");
    wait_pc    = img.sym("cl_abs_wait");
    mod_line   = img.sym("cl_abs_mod");
    miss_line  = img.sym("cl_abs_miss");
    nc_line    = img.sym("cl_abs_nc");
  endfunction

  local function void fail(string msg);
    if (failed) return;
    failed   = 1'b1;
    fail_msg = msg;
    $display("[cl] cycle %0d FAIL: %s", vif.cycle, msg);
  endfunction

  // A check fails the test at the end of the sequence, so that every step runs and reports.
  local function void check(bit ok, string msg);
    if (ok) return;
    errs.push_back(msg);
    $display("[cl] cycle %0d error: %s", vif.cycle, msg);
  endfunction

  function void record(int c, ib_pkg::ib_retire_t r);
    if (en && r.kind == ib_pkg::RET_INSN && r.mem_valid && r.mem_we && r.mem_addr == ready_addr)
      ready[c] = r.mem_wdata;
  endfunction

  // Each cycle (the bench's negedge sample): the watched line's events.
  function void sample ();
    if (!en || vif.rst_n !== 1'b1 || watch_line == 0) return;
    if (mon.req_valid[0] === 1'b1 && mon.req_ready[0] === 1'b1 && req_cyc == 0 &&
        (mon.req_addr[0] & ~32'h1f) == watch_line) begin
      req_cyc = vif.cycle;
      req_op  = mon.req_op[0];
      req_id  = mon.req_id[0];
    end
    if (mon.rsp_valid[0] === 1'b1 && req_cyc != 0 && rsp_cyc == 0 && mon.rsp_id[0] == req_id &&
        (mon.rsp_last[0] === 1'b1 || mon.rsp_kind[0] == 1'(ib_coh_pkg::COH_RSP_COMP)))
      rsp_cyc = vif.cycle;
    if (mon.snp_valid[1] === 1'b1 && mon.snp_ready[1] === 1'b1 && snp_cyc == 0 &&
        32'(mon.snp_line[1]) == (watch_line >> 5))
      snp_cyc = vif.cycle;
    if (mon.srsp_valid[1] === 1'b1 && mon.srsp_ready[1] === 1'b1 && snp_cyc != 0 &&
        mon.srsp_data[1] === 1'b1)
      snp_data = 1'b1;
    if (l2.arvalid === 1'b1 && l2.arready === 1'b1 && ar_cyc == 0 &&
        (l2.araddr & ~32'h1f) == watch_line) begin
      ar_cyc = vif.cycle;
      ar_id  = l2.arid;
    end
    if (l2.rvalid === 1'b1 && l2.rready === 1'b1 && l2.rlast === 1'b1 && ar_cyc != 0 &&
        rl_cyc == 0 && l2.rid == ar_id)
      rl_cyc = vif.cycle;
  endfunction

  local task xfer(int core, bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata);
    ib_apb_pkg::ib_apb_txn t = new();
    t.write = write;
    t.addr  = addr;
    t.wdata = wdata;
    t.strb  = 4'hF;
    @(posedge vif.clk);
    vif.dbg_core = core[0];
    drv.transfer(t);
    n_xfer++;
    rdata = t.rdata;
    if (t.slverr || t.timed_out) begin
      fail($sformatf(
           "APB core %0d %s: PSLVERR %0d, timed out %0d", core, t.sprint(), t.slverr, t.timed_out));
    end
  endtask

  // Writes ABSCMD of core c and reads its ABSSTATUS until BUSY is 0: the cycle the ABSCMD write
  // ended and the cycle the read with BUSY 0 ended. ERR must be 0.
  local task abs_run(int c, bit [31:0] cmd, string what, output longint unsigned t_cmd,
                     output longint unsigned t_rd0);
    bit          [31:0] st;
    int unsigned        n = 0;
    xfer(c, 1'b1, A_ABSCMD, cmd, st);
    t_cmd = vif.cycle;
    do begin
      xfer(c, 1'b0, A_ABSSTATUS, 0, st);
      n++;
    end while (st[0] && n < MaxPolls && !failed);
    t_rd0 = vif.cycle;
    check(!st[0], $sformatf("%s: core %0d command %h still busy after %0d reads", what, c, cmd, n));
    check(st[10:8] == 3'd0, $sformatf("%s: core %0d command %h: ERR %0d", what, c, cmd, st[10:8]));
  endtask

  // Core c's abstract word write of v at a.
  local task mem_write(int c, bit [31:0] a, bit [31:0] v, string what,
                       output longint unsigned t_cmd, output longint unsigned t_rd0);
    bit [31:0] unused;
    xfer(c, 1'b1, A_ABSADDR, a, unused);
    xfer(c, 1'b1, A_ABSDATA0, v, unused);
    abs_run(c, CmdMemWrWord, what, t_cmd, t_rd0);
  endtask

  // Core c's abstract word read at a: must return exp.
  local task mem_read_chk(int c, bit [31:0] a, bit [31:0] exp, string what);
    bit [31:0] v;
    longint unsigned t_cmd, t_rd0;
    xfer(c, 1'b1, A_ABSADDR, a, v);
    abs_run(c, CmdMemRdWord, what, t_cmd, t_rd0);
    xfer(c, 1'b0, A_ABSDATA0, 0, v);
    check(
        v == exp, $sformatf(
        "%s: core %0d abstract read %h at cycle %0d: %h, %h written", what, c, a, vif.cycle, v, exp
        ));
  endtask

  // Core c's abstract CSR write; its model takes it.
  local task csr_write(int c, bit [15:0] csr, bit [31:0] v, string what);
    bit [31:0] unused;
    longint unsigned t_cmd, t_rd0;
    int exp;
    void'(ib_ref_dpi_pkg::ib_ref_select(c));
    exp = ib_ref_dpi_pkg::ib_ref_dbg_csr_write(32'(csr), v);
    void'(ib_ref_dpi_pkg::ib_ref_select(0));
    check(exp == 0, $sformatf("%s: model of core %0d refuses CSR %h = %h", what, c, csr, v));
    xfer(c, 1'b1, A_ABSDATA0, v, unused);
    abs_run(c, CmdCsrWr | 32'(csr), what, t_cmd, t_rd0);
  endtask

  local function void watch(bit [31:0] line);
    watch_line = line;
    req_cyc    = 0;
    rsp_cyc    = 0;
    snp_cyc    = 0;
    snp_data   = 1'b0;
    ar_cyc     = 0;
    rl_cyc     = 0;
  endfunction

  local function string events(longint unsigned t_cmd, longint unsigned t_rd0);
    return $sformatf(
        {
          "ABSCMD written at %0d, core 0 request (op %0d) at %0d, its last response beat at %0d, ",
          "snoop of core 1 at %0d (data %0d), L2 AR at %0d, last R at %0d; BUSY read 0 at %0d"
        },
        t_cmd,
        req_op,
        req_cyc,
        rsp_cyc,
        snp_cyc,
        snp_data,
        ar_cyc,
        rl_cyc,
        t_rd0
    );
  endfunction

  // After BUSY read 0: waits (at most WaitMax cycles) for the response of the write's line
  // and, with need_r, for the L2's last R beat, so that the report has their cycles.
  local task settle(bit need_r);
    for (int i = 0; i < WaitMax && (rsp_cyc == 0 || (need_r && rl_cyc == 0)); i++)
      @(posedge vif.clk);
  endtask

  local task halt(int c);
    bit [31:0] v;
    bit [31:0] pc;
    xfer(c, 1'b1, A_DCTRL, 32'h1, v);
    for (int i = 0; i < 40; i++) begin
      xfer(c, 1'b0, A_DSTATUS, 0, v);
      if (v[0]) break;
    end
    if (!v[0]) begin
      fail($sformatf("core %0d: not halted after its halt request (DSTATUS %h)", c, v));
      return;
    end
    xfer(c, 1'b0, A_DPC, 0, v);
    void'(ib_ref_dpi_pkg::ib_ref_select(c));
    pc = ib_ref_dpi_pkg::ib_ref_get_pc();
    void'(ib_ref_dpi_pkg::ib_ref_select(0));
    check(v == pc && v >= wait_pc && v < wait_pc + 8, $sformatf(
          "core %0d halted: DPC %h, model pc %h, the loop at %h", c, v, pc, wait_pc));
  endtask

  task run();
    bit [31:0] v;
    longint unsigned t_cmd, t_rd0;
    int unsigned lat_min, lat_max, b_min, b_max;
    if (!en) return;
    drv.drive_idle();
    wait (ready[0] == 1 && ready[1] == 1 || failed);
    if (failed) return;
    repeat (50) @(posedge vif.clk);
    halt(0);
    halt(1);
    if (failed) return;
    // A: the line Modified in core 1
    watch(mod_line);
    mem_write(0, mod_line + 4, ValMod, "Modified in core 1", t_cmd, t_rd0);
    settle(1'b0);
    $display("[cl] abstract write, line Modified in core 1: %s", events(t_cmd, t_rd0));
    check(req_cyc != 0 && rsp_cyc != 0 && rsp_cyc < t_rd0, {
          "Modified in core 1: BUSY read 0 before core 0's line was written unique: ",
          events(t_cmd, t_rd0)
          });
    check(snp_cyc != 0 && snp_data, "Modified in core 1: no snoop of core 1 answered with data");
    watch(0);
    mem_read_chk(1, mod_line + 4, ValMod, "Modified in core 1, core 0's write");
    mem_read_chk(1, mod_line, ValCore1, "Modified in core 1, core 1's store");
    // B: a missing line, slow memory
    lat_min           = mem.cfg.lat_min;
    lat_max           = mem.cfg.lat_max;
    b_min             = mem.cfg.b_lat_min;
    b_max             = mem.cfg.b_lat_max;
    mem.cfg.lat_min   = SlowLat;
    mem.cfg.lat_max   = SlowLat;
    mem.cfg.b_lat_min = SlowLat;
    mem.cfg.b_lat_max = SlowLat;
    watch(miss_line);
    mem_write(0, miss_line + 8, ValMiss, "missing line", t_cmd, t_rd0);
    settle(1'b1);
    $display("[cl] abstract write, missing line: %s", events(t_cmd, t_rd0));
    check(ar_cyc != 0, "missing line: no AXI read of the line by the L2");
    check(
        rl_cyc != 0 && rl_cyc < t_rd0, {
        "missing line: BUSY read 0 before the L2's last R beat of the line: ", events(t_cmd, t_rd0)
        });
    check(
        req_cyc != 0 && rsp_cyc != 0 && rsp_cyc < t_rd0, {
        "missing line: BUSY read 0 before core 0's line was written unique: ", events(t_cmd, t_rd0)
        });
    watch(0);
    mem_read_chk(1, miss_line + 8, ValMiss, "missing line");
    // C: D-cache disabled, a WriteNoSnoop
    csr_write(0, CsrMcachectl, 32'h1, "D-cache disable");
    watch(nc_line);
    mem_write(0, nc_line + 12, ValNc, "D-cache disabled", t_cmd, t_rd0);
    settle(1'b0);
    $display("[cl] abstract write, D-cache disabled: %s", events(t_cmd, t_rd0));
    check(req_cyc != 0 && req_op == 4'(ib_coh_pkg::COH_WRITE_NO_SNOOP), {
          "D-cache disabled: no WriteNoSnoop of the line: ", events(t_cmd, t_rd0)});
    check(rsp_cyc != 0 && rsp_cyc < t_rd0, {
          "D-cache disabled: BUSY read 0 before the write's completion: ", events(t_cmd, t_rd0)});
    watch(0);
    mem_read_chk(1, nc_line + 12, ValNc, "D-cache disabled");
    csr_write(0, CsrMcachectl, 32'h3, "D-cache enable");
    mem.cfg.lat_min   = lat_min;
    mem.cfg.lat_max   = lat_max;
    mem.cfg.b_lat_min = b_min;
    mem.cfg.b_lat_max = b_max;
    // Release and resume both cores.
    for (int c = 0; c < 2; c++) begin
      void'(ib_ref_dpi_pkg::ib_ref_select(c));
      v = 32'(ib_ref_dpi_pkg::ib_ref_dbg_mem_write(go_addr, 4, 32'h1));
      void'(ib_ref_dpi_pkg::ib_ref_select(0));
      check(v == 0, $sformatf("model of core %0d refuses the write of cl_abs_go", c));
      mem_write(c, go_addr, 32'h1, "cl_abs_go", t_cmd, t_rd0);
    end
    for (int c = 0; c < 2; c++) begin
      xfer(c, 1'b1, A_DCTRL, 32'h2, v);
      xfer(c, 1'b0, A_DSTATUS, 0, v);
      check(!v[0] && v[3], $sformatf("core %0d after its resume: DSTATUS %h", c, v));
    end
    done = 1'b1;
    if (errs.size() != 0) fail(errs[0]);
  endtask

  function void report();
    if (!en) return;
    if (errs.size() != 0) fail(errs[0]);
    if (!done) fail("the abstract-command sequence did not finish");
    $display("[cl] abstract commands: %0d APB transfers", n_xfer);
  endfunction

endclass : ib_cl_dbg_abs
