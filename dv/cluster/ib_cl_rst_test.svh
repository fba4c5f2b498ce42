// ib_cl_rst_test: reset of the cluster under traffic (+PROG, cl_rst_traffic). The program runs
// on both cores under the base test's checks until a random cycle (seeded: RstMin to RstMax
// cycles after the fetch enable, then at the first falling edge with a burst outstanding on the
// L2's AXI master, at most BusyWait cycles later; both programs must still be running). rst_ni
// is then asserted at a random point of the clock period (asynchronously), the fetch enables
// dropped, and held for HoldMin to HoldMax rising edges; the debug and watchdog resets stay
// high. While it holds, the AXI memory is cleared and reloaded with the image (the memory model
// drops the bursts in flight, its reset rule), the coherence checker and both cores' checkers
// start anew and each core's reference model is reset to boot. From the first falling edge
// after the assertion to the fetch enable 8 cycles after the release, the L2 master's AWVALID,
// WVALID and ARVALID, both TCM slave ports' BVALID and RVALID, the peripheral requests and
// fault_o, safe_state_o and reset_req_o must be 0 (the AXI specification's reset rule; the
// fault collectors are in the reset domain). The second run must then pass every check of the
// base test (both programs' exit codes, every record checked by the models, coherence, reads of
// the other core's stores) within the cycle limit. The AXI protocol checker on the L2's master
// (its counts cleared by the reset) and the units' assertions run throughout.
class ib_cl_rst_test extends ib_cl_test;

  localparam int unsigned RstMin = 2_000;
  localparam int unsigned RstMax = 12_000;
  localparam int unsigned BusyWait = 2_000;
  localparam int unsigned HoldMin = 8;
  localparam int unsigned HoldMax = 40;
  localparam int unsigned PeriodPs = 2352;  // the bench's core clock period

  bit quiet_on;  // the reset-value check of the outputs runs
  int unsigned n_quiet;  // falling edges checked

  function new(virtual ib_cl_if vif, ib_axi_pkg::ib_axi_vif axi_vifs[$]);
    super.new(vif, axi_vifs);
  endfunction

  // The outputs that have a value in reset, at a falling edge while quiet_on.
  task check_quiet();
    while (quiet_on) begin
      @(negedge vif.clk);
      if (!quiet_on) break;
      n_quiet++;
      if ({vif.m_awvalid, vif.m_wvalid, vif.m_arvalid} !== 3'b000 ||
          {vif.s_bvalid, vif.s_rvalid, vif.periph_req} !== 6'b000000 ||
          {vif.fault, vif.safe_state, vif.reset_req} !== 3'b000) begin
        fail($sformatf(
             {
               "output not at its reset value in or just after the reset: AWVALID %b WVALID %b ",
               "ARVALID %b, TCM BVALID %b RVALID %b, peripheral request %b, fault %b safe %b ",
               "reset request %b"
             },
             vif.m_awvalid,
             vif.m_wvalid,
             vif.m_arvalid,
             vif.s_bvalid,
             vif.s_rvalid,
             vif.periph_req,
             vif.fault,
             vif.safe_state,
             vif.reset_req
             ));
        quiet_on = 1'b0;
      end
    end
  endtask

  // The image again in the AXI memory (cleared first) and the coherence checker's memory, new
  // checkers, both models reset to boot.
  function void reload();
    ram.clear();
    init_mem = new();
    coh      = new(init_mem);
    foreach (img.bytes[a]) begin
      if (ib_pkg::ib_region(cfg, a) == ib_pkg::REGION_AXIMEM) begin
        ram.write8(a, img.bytes[a]);
        init_mem.write8(a, img.bytes[a]);
      end
    end
    for (int c = 0; c < 2; c++) begin
      chk[c]             = new(c, cfg, vif, coh);
      chk[c].tohost      = img.sym("tohost");
      chk[c].result_base = img.has_sym("tb_result") ? img.sym("tb_result") : 32'h0;
      chk[c].model_load(cfg_id, img.sym("_start"), vif.hart_id + c, img);
    end
  endfunction

  virtual task run();
    longint unsigned t0;
    longint unsigned t_rst;
    longint unsigned n_ret1   [2];
    int unsigned     busy = 0;
    int unsigned     n_out;
    int unsigned     hold;
    int unsigned     phase_ps;
    if (!$value$plusargs("PROG=%s", prog)) prog = "";
    if (!$value$plusargs("SW_DIR=%s", sw_dir)) sw_dir = ".";
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    power_on();
    mem_setup();
    foreach (mem[i]) mem[i].run();
    if (prog == "") fail("no program (+PROG=<name>)");
    else if (load_image(sw_dir)) begin
      vif.boot_addr = '{img.sym("_start"), img.sym("_start")};
      for (int c = 0; c < 2; c++) begin
        chk[c].model_load(cfg_id, img.sym("_start"), vif.hart_id + c, img);
      end
    end
    release_reset(20, 2'b11, t0);
    // Run 1 up to the reset.
    t_rst = t0 + RstMin + $urandom_range(RstMax - RstMin);
    run_loop(t0, t_rst);
    while (errors.size() == 0 && mem[0].drv.outstanding() == 0 && busy < BusyWait) begin
      run_loop(t0, vif.cycle + 1);
      busy++;
    end
    if (errors.size() == 0) begin
      n_out = mem[0].drv.outstanding();
      check(n_out != 0, $sformatf(
            "no burst outstanding on the L2's master within %0d cycles", BusyWait));
      check(!chk[0].done && !chk[1].done, "a program ended before the reset");
      for (int c = 0; c < 2; c++) n_ret1[c] = chk[c].n_ret;
      phase_ps = $urandom_range(PeriodPs - 1);
      hold     = HoldMin + $urandom_range(HoldMax - HoldMin);
      $display("%s",
               $sformatf(
                   {"[cl] reset at cycle %0d + %0d ps (%0d after the fetch enable), held %0d ",
                    "cycles: run 1 had %0d and %0d records checked, %0d read and %0d write bursts ",
                    "accepted, %0d outstanding"}, vif.cycle, phase_ps, vif.cycle - t0, hold,
                     n_ret1[0], n_ret1[1], mem[0].drv.n_reads, mem[0].drv.n_writes, n_out));
    end
    if (errors.size() == 0) begin
      #(1ps * phase_ps);
      $display("[cl] rst_ni asserted at %0t", $time);
      vif.rst_n        = 1'b0;
      vif.fetch_enable = 2'b00;
      quiet_on         = 1'b1;
      fork
        check_quiet();
      join_none
      reload();
      release_reset(hold, 2'b11, t0);
      quiet_on = 1'b0;
      check(n_quiet >= hold + 6, $sformatf("%0d falling edges checked in the reset", n_quiet));
      // Run 2 to the end.
      run_loop(t0);
    end
    repeat (DeferDrain) @(negedge vif.clk);
    coh.process(vif.cycle + ib_cl_coh_checker::DeferCycles);
    if (errors.size() == 0) report();
    finish();
  endtask

endclass : ib_cl_rst_test
