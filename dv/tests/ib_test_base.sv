// ib_test_base: common frame of the top-level tests. run() builds the environment, holds the
// core in reset with fetch disabled, starts the agents and scoreboards and a cycle watchdog,
// calls body(), then checks the scoreboards and prints the final line "PASS <name>" or
// "FAIL <name>: <reason>" (a failure ends with $fatal, so the simulator exits non-zero).
// Helpers: reset, image loading (backdoor), program runs to the tohost store, result words, the
// TCM layout of a generated program, the instruction-fetch region check (region_check).
virtual class ib_test_base;

  string name;
  ib_tb_vifs vifs;
  ib_env env;
  longint unsigned max_cycles = 400_000;  // watchdog, core cycles
  string errors[$];
  string sw_dir;  // directory of the built programs (+SW_DIR)
  // Instruction-fetch region check (ib_ifetch_region_monitor), set by a test in its constructor:
  // armed by each image whose entry point is in AXI memory, disarmed by any other image; a read
  // outside the lines of the image and their next lines fails the test at its end.
  bit region_check;
  ib_ifetch_region_monitor region_mon;

  function new(string name, ib_tb_vifs vifs);
    this.name = name;
    this.vifs = vifs;
    if (!$value$plusargs("SW_DIR=%s", sw_dir)) sw_dir = "";
  endfunction

  // The test's own steps.
  pure virtual task body();

  // Knobs set before the agents start.
  virtual function void configure();
  endfunction

  function void fail(string msg);
    errors.push_back(msg);
    $display("[%0d] %s: error: %s", vifs.core_cr.cycle, name, msg);
  endfunction

  function void check(bit cond, string msg);
    if (!cond) fail(msg);
  endfunction

  function void note(string msg);
    $display("[%0d] %s: %s", vifs.core_cr.cycle, name, msg);
  endfunction

  function longint unsigned cycle();
    return vifs.core_cr.cycle;
  endfunction

  task clks(int unsigned n);
    vifs.core_cr.wait_clks(n);
  endtask

  // Asserts the core and debug resets (fetch disabled) and releases them after n cycles.
  task reset_dut(int unsigned n = 8);
    vifs.probe.fetch_enable = 1'b0;
    fork
      vifs.dbg_cr.pulse_reset(4);
      vifs.wdt_cr.pulse_reset(4);
    join_none
    vifs.core_cr.pulse_reset(n);
    clks(2);
  endtask

  task start_fetch();
    @(negedge vifs.core_cr.clk);
    vifs.probe.fetch_enable = 1'b1;
  endtask

  // Loads <sw_dir>/<prog>.vmem and .sym by backdoor (both TCMs cleared first); sets the boot
  // address, the tohost word and the result area (symbol tb_result, tb_result_words words).
  function ib_mem_image load_program(string prog);
    ib_mem_image img = new();
    if (sw_dir == "") begin
      fail("no +SW_DIR given");
      return img;
    end
    if (!img.load_vmem({sw_dir, "/", prog, ".vmem"})) begin
      fail($sformatf("cannot read %s/%s.vmem", sw_dir, prog));
      return img;
    end
    if (!img.load_syms({sw_dir, "/", prog, ".sym"})) begin
      fail($sformatf("cannot read %s/%s.sym", sw_dir, prog));
      return img;
    end
    load_image(img);
    return img;
  endfunction

  function void load_image(ib_mem_image img);
    env.loader.clear(0);
    env.loader.clear(1);
    env.loader.load(img);
    use_image(img);
  endfunction

  // Boot address, tohost and result area of an image (loaded by any means).
  function void use_image(ib_mem_image img);
    vifs.probe.boot_addr = img.sym("_start");
    env.sb.tohost_valid  = 1'b1;
    env.sb.tohost_addr   = img.sym("tohost");
    if (img.has_sym("tb_result")) begin
      env.sb.result_base  = img.sym("tb_result");
      env.sb.result_words = 64;
    end
    env.sb.clear_program_state();
    if (region_mon != null) begin
      if (ib_pkg::ib_region(env.cfg, img.sym("_start")) == ib_pkg::REGION_AXIMEM)
        region_mon.arm(img);
      else region_mon.disarm();
    end
  endfunction

  // Runs until the program stores to tohost (or max cycles); returns the exit code (value >> 1),
  // or -1 on time-out. A value without bit 0 set is reported as an error.
  task run_program(longint unsigned limit, output int code);
    longint unsigned t0 = cycle();
    code = -1;
    if (!vifs.probe.fetch_enable) start_fetch();
    while (!env.sb.tohost_seen && cycle() - t0 < limit && env.failure() == "") begin
      vifs.core_cr.sleep_clks(64);
    end
    if (env.failure() != "") return;
    if (!env.sb.tohost_seen) begin
      fail($sformatf(
           "program did not finish in %0d cycles (%0d instructions retired)", limit, env.sb.n_insn
           ));
      return;
    end
    if (env.sb.tohost_val[0] != 1'b1) fail($sformatf("tohost value %h", env.sb.tohost_val));
    code = int'(env.sb.tohost_val >> 1);
  endtask

  // A generated program in the TCMs: code from the ITCM base (at most code_limit bytes), data
  // from DTCM + 0x800, tohost at DTCM + 0x1000.
  function ib_gen_pkg::ib_rand_prog tcm_prog(int unsigned code_limit);
    ib_gen_pkg::ib_rand_prog g = new();
    g.base        = env.cfg.ItcmBase;
    g.limit_bytes = (env.cfg.ItcmBytes < code_limit) ? env.cfg.ItcmBytes : code_limit;
    g.data_base   = env.cfg.DtcmBase + 32'h800;
    g.tohost_addr = env.cfg.DtcmBase + 32'h1000;
    g.itcm_end    = env.cfg.ItcmBase + env.cfg.ItcmBytes;
    return g;
  endfunction

  function bit [31:0] result(int unsigned idx);
    if (!env.sb.results.exists(idx)) begin
      fail($sformatf("result word %0d was not written", idx));
      return 0;
    end
    return env.sb.results[idx];
  endfunction

  local task watchdog();
    while (cycle() < max_cycles) vifs.core_cr.sleep_clks(1000);
    $display("FAIL %s: watchdog: %0d cycles", name, max_cycles);
    $fatal(1, "watchdog");
  endtask

  task run();
    string reason;
    vifs.probe.hart_id      = 32'h0;
    vifs.probe.boot_addr    = ib_pkg::IbCfgDefault.ItcmBase;
    vifs.probe.fetch_enable = 1'b0;
    fork
      vifs.core_cr.power_on();
      vifs.dbg_cr.power_on();
      vifs.wdt_cr.power_on();
    join
    env = new(vifs);
    configure();
    env.start();
    fork
      watchdog();
    join_none
    if (region_check) begin
      region_mon = new(vifs.axi_i, 1'b0);
      fork
        region_mon.run();
      join_none
    end
    note($sformatf("configuration %s", env.cfg_id == 1 ? "channel" : "ftl"));
    body();
    // Every FP op that retired with a late completion completes (committed ops always do)
    env.sb.drain_fp(200);
    // Peripheral timeouts at the fault collector against the ones the bus monitor saw
    env.fault_chk.check_periph_events(env.periph.mon);
    if (env.fault_chk.model.n_events != 0) note(env.fault_chk.report());
    if (region_mon != null && region_mon.n_reads != 0) begin
      note($sformatf(
           "instruction master: %0d reads checked, %0d outside the image's lines",
           region_mon.n_reads,
           region_mon.n_bad
           ));
    end
    if (region_mon != null && region_mon.failed) errors.push_back(region_mon.fail_msg);
    reason = env.failure();
    if (reason != "") errors.push_front(reason);
    note($sformatf("ended at cycle %0d (cycle limit %0d)", cycle(), max_cycles));
    if (errors.size() == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %s", name, errors[0]);
      $fatal(1, "test failed");
    end
  endtask

endclass : ib_test_base
