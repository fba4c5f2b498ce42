// ib_cl_test: one program on both cores of ib_cluster (or of the bench's validation system,
// tb_cl_ls). Loads <SW_DIR>/<PROG>.vmem and .sym (the cluster layout: code and shared data in
// AXI memory), puts the AXI-memory bytes into the memory behind the DUT's AXI masters (the L2's
// master in ib_cluster; one memory-model slave per master: random ready, latency and stalls,
// reads of different IDs reordered) and the whole image into each core's reference-model
// instance, resets the DUT with both cores booting at _start (hart IDs hart_id_i and
// hart_id_i + 1, hart_id_i even) and runs until both cores have stored to tohost. Each cycle
// both cores' records are checked by their models and fed to the coherence checker. The test
// passes when both programs end with exit code 0 (their own checks: counters at N0 + N1,
// litmus outcomes, final line contents), no model mismatch, no coherence violation or
// unresolved load, each core made at least MinReads reads of AXI memory and read bytes the
// other core stored, no fault output rose, no peripheral request and no AXI ID above 15 was
// seen. Prints "PASS cl <prog>" or "FAIL cl <prog>: <first failure>". An extended test
// (ib_cl_xtest) adds its checks through the hooks start_hook (once fetch is enabled), cycle_hook
// (each cycle after the records are checked) and report_hook (at the end, before the verdict),
// and allows the fault output while fault_allowed returns 1. A test with a run of its own (the
// IPC and reset tests) overrides run and builds it from power_on, release_reset and run_loop.
class ib_cl_test;

  localparam int unsigned MinReads = 10;
  localparam int unsigned DeferDrain = 8;  // cycles after both programs end

  virtual ib_cl_if vif;
  ib_pkg::ib_cfg_t cfg;
  ib_axi_mem_pkg::ib_axi_mem_agent mem[$];  // one per AXI master of the DUT
  ib_axi_mem_pkg::ib_axi_mem ram;  // the memory behind them
  ib_axi_mem_pkg::ib_axi_mem init_mem;
  ib_cl_coh_checker coh;
  ib_cl_core_chk chk[2];
  ib_mem_image img;
  string prog;
  string sw_dir;
  int cfg_id;  // the reference model's configuration: 0 ftl, 1 channel
  string errors[$];
  longint unsigned max_cycles = 500_000;
  bit [1:0] run_mask = 2'b11;  // the cores whose programs run_loop waits for

  function new(virtual ib_cl_if vif, ib_axi_pkg::ib_axi_vif axi_vifs[$]);
    this.vif = vif;
    cfg      = ib_pkg::IbCfgDefault;
    ram      = new();
    foreach (axi_vifs[i]) begin
      ib_axi_mem_pkg::ib_axi_mem_agent a = new($sformatf("m_axi%0d", i), axi_vifs[i], ram);
      mem.push_back(a);
    end
    init_mem = new();
    coh      = new(init_mem);
    for (int c = 0; c < 2; c++) chk[c] = new(c, cfg, vif, coh);
    cfg_id = 0;
`ifdef IB_CFG_CHANNEL
    cfg_id = 1;
`endif
  endfunction

  virtual task start_hook();
  endtask

  virtual function void cycle_hook();
  endfunction

  virtual function void report_hook();
  endfunction

  // An extended test returns 1 while the fault output may be high (an error it injected).
  virtual function bit fault_allowed();
    return 1'b0;
  endfunction

  function void fail(string msg);
    errors.push_back(msg);
    $display("[cl] cycle %0d FAIL: %s", vif.cycle, msg);
  endfunction

  function void check(bit ok, string msg);
    if (!ok) fail(msg);
  endfunction

  // The memory behind the L2: random ready and latency, reordering between IDs, short stalls.
  // A test may set the first beat's least latency (+CL_LAT_MIN=n), the percentage of idle
  // cycles between beats (+CL_R_GAP_PCT=n) and of stall starts (+CL_STALL_PCT=n).
  function void mem_setup();
    int unsigned lat_min = 1;
    int unsigned r_gap_pct = 10;
    int unsigned stall_pct = 2;
    void'($value$plusargs("CL_LAT_MIN=%d", lat_min));
    void'($value$plusargs("CL_R_GAP_PCT=%d", r_gap_pct));
    void'($value$plusargs("CL_STALL_PCT=%d", stall_pct));
    foreach (mem[i]) begin
      mem[i].cfg.max_reads    = 16;
      mem[i].cfg.max_writes   = 8;
      mem[i].cfg.lat_min      = lat_min;
      mem[i].cfg.lat_max      = 24;
      mem[i].cfg.b_lat_min    = 1;
      mem[i].cfg.b_lat_max    = 12;
      mem[i].cfg.ar_ready_pct = 70;
      mem[i].cfg.aw_ready_pct = 70;
      mem[i].cfg.w_ready_pct  = 80;
      mem[i].cfg.r_gap_pct    = r_gap_pct;
      mem[i].cfg.reorder      = 1'b1;
      mem[i].cfg.stall_pct    = stall_pct;
      mem[i].cfg.stall_max    = 16;
      mem[i].cfg.excl_en      = 1'b1;
      mem[i].mon.keep         = 1'b0;
    end
  endfunction

  function bit load_image(string sw_dir);
    img = new();
    if (!img.load_vmem(
            {sw_dir, "/", prog, ".vmem"}
        ) || !img.load_syms(
            {sw_dir, "/", prog, ".sym"}
        )) begin
      fail($sformatf("program %s not found in %s", prog, sw_dir));
      return 1'b0;
    end
    foreach (img.bytes[a]) begin
      if (ib_pkg::ib_region(cfg, a) == ib_pkg::REGION_AXIMEM) begin
        ram.write8(a, img.bytes[a]);
        init_mem.write8(a, img.bytes[a]);
      end
    end
    foreach (chk[c]) begin
      chk[c].tohost      = img.sym("tohost");
      chk[c].result_base = img.has_sym("tb_result") ? img.sym("tb_result") : 32'h0;
    end
    return 1'b1;
  endfunction

  virtual task run();
    longint unsigned t0;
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
    start_hook();
    run_loop(t0);
    // Whatever is still deferred is decided now.
    repeat (DeferDrain) @(negedge vif.clk);
    coh.process(vif.cycle + ib_cl_coh_checker::DeferCycles);
    if (errors.size() == 0) report();
    finish();
  endtask

  // Power-on: the resets high for a moment, then asserted, so that the flops with an
  // asynchronous reset see its falling edge (they start from random values).
  task power_on();
    vif.rst_n     = 1'b1;
    vif.dbg_rst_n = 1'b1;
    vif.wdt_rst_n = 1'b1;
    #10ps;
    vif.rst_n        = 1'b0;
    vif.dbg_rst_n    = 1'b0;
    vif.wdt_rst_n    = 1'b0;
    vif.fetch_enable = 2'b00;
    vif.hart_id      = 32'h0;
    vif.boot_addr    = '{default: 32'h0};
  endtask

  // Holds the resets for hold cycles, releases them, and after 8 cycles enables the fetch of
  // the cores in fetch (unless a check failed); t0 is that cycle.
  task release_reset(int unsigned hold, bit [1:0] fetch, output longint unsigned t0);
    repeat (hold) @(posedge vif.clk);
    vif.rst_n     <= 1'b1;
    vif.dbg_rst_n <= 1'b1;
    vif.wdt_rst_n <= 1'b1;
    repeat (8) @(posedge vif.clk);
    if (errors.size() == 0) vif.fetch_enable <= fetch;
    t0 = vif.cycle;
  endtask

  // Checks both cores' records each cycle (at the falling edge) until the programs of the cores
  // in run_mask have stored to tohost, a check failed, max_cycles passed since t0 or, with stop
  // non-zero, the cycle stop is reached.
  task run_loop(longint unsigned t0, longint unsigned stop = 0);
    while (errors.size() == 0 && !((chk[0].done || !run_mask[0]) &&
                                   (chk[1].done || !run_mask[1]))) begin
      if (stop != 0 && vif.cycle >= stop) break;
      @(negedge vif.clk);
      chk[0].sample();
      chk[1].sample();
      coh.process(vif.cycle);
      cycle_hook();
      if ((vif.fault === 1'b1 && !fault_allowed()) || vif.safe_state === 1'b1 ||
          vif.reset_req === 1'b1) begin
        fail($sformatf(
             "fault output raised (fault %b, safe state %b, reset request %b)",
             vif.fault,
             vif.safe_state,
             vif.reset_req
             ));
      end
      foreach (chk[c]) begin
        if (chk[c].failed) fail(chk[c].fail_msg);
        // A program that ended with a failing check ends the test (the other core may wait for
        // it at a barrier).
        if (chk[c].done && chk[c].exit_val != 32'h1 && errors.size() == 0) begin
          fail($sformatf(
               "core %0d: exit code %0d at cycle %0d (the program's failing check)",
               c,
               chk[c].exit_val >> 1,
               chk[c].t_done
               ));
        end
      end
      if (coh.failed) fail(coh.fail_msg);
      if (vif.cycle - t0 > max_cycles) begin
        fail($sformatf(
             {
               "programs not finished in %0d cycles (last records: core 0 pc %h at cycle %0d%s, ",
               "core 1 pc %h at cycle %0d%s)"
             },
             max_cycles,
             chk[0].last_pc,
             chk[0].last_cyc,
             chk[0].done ? " done" : "",
             chk[1].last_pc,
             chk[1].last_cyc,
             chk[1].done ? " done" : ""
             ));
      end
    end
  endtask

  function void report();
    for (int c = 0; c < 2; c++) begin
      check(chk[c].exit_val == 32'h1, $sformatf(
            "core %0d: exit code %0d (tohost %h; the program's failing check)",
            c,
            chk[c].exit_val >> 1,
            chk[c].exit_val
            ));
      check(coh.n_loads[c] >= MinReads, $sformatf(
            "core %0d: %0d reads of AXI memory checked (at least %0d expected)",
            c,
            coh.n_loads[c],
            MinReads
            ));
      check(coh.n_remote[c] > 0, $sformatf("core %0d: read no byte the other core stored", c));
      $display("%s",
               $sformatf(
                   {"[cl] core %0d: exit at cycle %0d, %0d records checked by model %0d, %0d to ",
                    "AXI memory, results %h %h %h %h"}, c, chk[c].t_done, chk[c].n_ret, c,
                     chk[c].n_axi, chk[c].result[0], chk[c].result[1], chk[c].result[2],
                     chk[c].result[3]));
    end
    check(coh.pending() == 0, $sformatf("coherence: %0d events not decided", coh.pending()));
    check(!coh.failed, coh.fail_msg);
    check(coh.n_unresolved == 0, $sformatf(
          "coherence: %0d load bytes whose store could not be identified by value", coh.n_unresolved
          ));
    check(vif.id_hi_seen !== 1'b1, "an AXI ID above 15 on the L2's master");
    check(vif.asserts_on === 1'b1, "the simulation's assertions are not on");
    check(vif.periph_reqs == 0, $sformatf("%0d peripheral requests", vif.periph_reqs));
    report_hook();
    $display("[cl] %s", coh.summary());
    foreach (mem[i]) begin
      $display("[cl] AXI port %0d: %0d read bursts, %0d write bursts", i, mem[i].drv.n_reads,
               mem[i].drv.n_writes);
    end
  endfunction

  function void finish();
    if (errors.size() == 0) $display("PASS cl %s (%0d cycles)", prog, vif.cycle);
    else $display("FAIL cl %s: %s", prog, errors[0]);
    $finish;
  endfunction

endclass : ib_cl_test
