// ib_cl_dbg_seq: halt groups and the debug APB split (cluster chapter, debug port and halt
// groups; debug chapter, DCTRL and DSTATUS), for a program that has the symbols cl_dbg_ready
// (the DTCM word each core stores 1 to once core 0 has written HALTGRP = 3, and 2 once core 0
// has written HALTGRP = 0 again). Through the APB master of the test (ib_apb_driver; the core
// selected by dbg_paddr_i[12]):
//   1. DID of both cores reads 0x4942_0001;
//   2. after ready 1: HALTREQ to core 0; DSTATUS of core 0 shows HALTED with CAUSE 3; core 1,
//      a member of the group, halts too: DSTATUS HALTED, CAUSE 3 (halt request, the cause a
//      group halt reports), and the cycles from core 0's halted state to core 1's are measured;
//   3. RESUMEREQ to core 1 only: core 1 runs (RUNNING, RESUMEACK) while core 0 stays halted for
//      500 cycles (no resume group); then RESUMEREQ to core 0;
//   4. after ready 2 (core 1 no longer in the group): HALTREQ to core 0; core 1 must not halt
//      within 1000 cycles; RESUMEREQ to core 0.
// Each transfer must answer without PSLVERR. The programs go on between the steps (their model
// checks continue across the halts: a halt retires nothing and the resume continues at DPC).
class ib_cl_dbg_seq;

  localparam bit [11:0] A_DCTRL = 12'h000, A_DSTATUS = 12'h004, A_DID = 12'h00C;
  localparam int unsigned GroupMax = 1000;  // cycles allowed for the group halt

  virtual ib_cl_if vif;
  ib_apb_pkg::ib_apb_driver drv;
  bit [31:0] ready_addr;
  bit en;
  int unsigned ready[2];  // the last value each core stored to cl_dbg_ready
  bit done;
  longint unsigned grp_lat;
  int unsigned n_xfer;
  bit failed;
  string fail_msg;

  function new(virtual ib_cl_if vif, virtual ib_apb_if apb_vif);
    this.vif = vif;
    drv      = new("cl_dbg", apb_vif);
  endfunction

  function void configure(ib_mem_image img);
    if (!img.has_sym("cl_dbg_ready")) return;
    en         = 1'b1;
    ready_addr = img.sym("cl_dbg_ready");
  endfunction

  local function void fail(string msg);
    if (failed) return;
    failed   = 1'b1;
    fail_msg = msg;
    $display("[cl] cycle %0d FAIL: %s", vif.cycle, msg);
  endfunction

  function void record(int c, ib_pkg::ib_retire_t r);
    if (en && r.kind == ib_pkg::RET_INSN && r.mem_valid && r.mem_we && r.mem_addr == ready_addr)
      ready[c] = r.mem_wdata;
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

  local task wait_halted(int core, bit [2:0] cause, string step);
    bit [31:0] v;
    for (int i = 0; i < 40; i++) begin
      xfer(core, 1'b0, A_DSTATUS, 0, v);
      if (v[0]) break;
    end
    if (!v[0] || v[10:8] != cause) begin
      fail($sformatf("%s: core %0d DSTATUS %h (HALTED, CAUSE %0d expected)", step, core, v, cause));
    end
  endtask

  task run();
    bit [31:0] v;
    longint unsigned t_h0, t_h1;
    if (!en) return;
    drv.drive_idle();
    for (int c = 0; c < 2; c++) begin
      xfer(c, 1'b0, A_DID, 0, v);
      if (v != 32'h4942_0001) fail($sformatf("core %0d: DID %h", c, v));
    end
    wait (ready[0] == 1 && ready[1] == 1 || failed);
    if (failed) return;
    repeat (100) @(posedge vif.clk);
    // group halt
    fork
      begin
        xfer(0, 1'b1, A_DCTRL, 32'h1, v);
      end
      begin
        wait (vif.halted[0] === 1'b1);
        t_h0 = vif.cycle;
        fork
          wait (vif.halted[1] === 1'b1);
          repeat (GroupMax) @(posedge vif.clk);
        join_any
        disable fork;
        t_h1 = vif.cycle;
        if (vif.halted[1] !== 1'b1)
          fail($sformatf("core 1 not halted %0d cycles after core 0 (halt group 3)", GroupMax));
        grp_lat = t_h1 - t_h0;
      end
    join
    if (failed) return;
    wait_halted(0, 3'd3, "halt request");
    wait_halted(1, 3'd3, "group halt");
    // resume core 1 alone
    xfer(1, 1'b1, A_DCTRL, 32'h2, v);
    repeat (500) @(posedge vif.clk);
    xfer(1, 1'b0, A_DSTATUS, 0, v);
    if (v[0] || !v[1] || !v[3]) fail($sformatf("core 1 after its resume: DSTATUS %h", v));
    if (vif.halted[0] !== 1'b1) fail("core 0 resumed by the resume of core 1");
    xfer(0, 1'b0, A_DSTATUS, 0, v);
    if (!v[0]) fail($sformatf("core 0 while core 1 resumed: DSTATUS %h (HALTED expected)", v));
    xfer(0, 1'b1, A_DCTRL, 32'h2, v);
    xfer(0, 1'b0, A_DSTATUS, 0, v);
    if (v[0] || !v[3]) fail($sformatf("core 0 after its resume: DSTATUS %h", v));
    // core 1 out of the group
    wait (ready[0] == 2 && ready[1] == 2 || failed);
    if (failed) return;
    xfer(0, 1'b1, A_DCTRL, 32'h1, v);
    wait_halted(0, 3'd3, "halt request, group 0");
    repeat (1000) @(posedge vif.clk);
    if (vif.halted[1] !== 1'b0) fail("core 1 halted with core 0 after leaving the halt group");
    xfer(1, 1'b0, A_DSTATUS, 0, v);
    if (v[0] || !v[1])
      fail($sformatf("core 1 outside the group: DSTATUS %h (running expected)", v));
    xfer(0, 1'b1, A_DCTRL, 32'h2, v);
    xfer(0, 1'b0, A_DSTATUS, 0, v);
    if (v[0]) fail($sformatf("core 0 after its second resume: DSTATUS %h", v));
    done = 1'b1;
  endtask

  function void report();
    if (!en) return;
    if (!done) fail("the debug sequence did not finish (the program ended first)");
    $display("[cl] debug: %0d APB transfers; group halt: core 1 halted %0d cycles after core 0",
             n_xfer, grp_lat);
  endfunction

endclass : ib_cl_dbg_seq
