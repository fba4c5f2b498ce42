// ib_cl_ipc_test: the two-core IPC target of the architecture's cluster section (two cores
// running dc_ftl_ipc with private data in AXI memory through the L2 each reach at least 90 % of
// the single-core figure). Core c runs its own image of dc_ftl_kernel, the program of the
// single-core test dc_ftl_ipc (<CL_IMG_DIR>/c<c>.vmem and .sym, ib_link_cluster_priv.ld: the
// code copied to the core's ITCM by cl_boot; data, stack, tohost and tb_result in the core's own
// region of AXI memory, from cl_boot to __stack_top). The memory behind the L2 answers every
// read at a fixed latency of 20 cycles, always ready (the single-core test's data master). Run
// 1: core 0 alone (core 1's fetch disabled), the single-core figure. Then every reset is
// asserted, the images are reloaded and run 2 has both cores at once. Each core's figure comes
// from its retirement records: the instructions retired after the record of the kernel's first
// mcycle read up to and including the second, over the cycles between those two records; the
// program's own counters (minstret and mcycle deltas, result words 0 and 1) must agree within
// CntSlack instructions and 1 % of the cycles. Every record is checked by the core's reference
// model, which also checks every value read from the core's region. Passes when the programs
// pass their own checks (CRCs), the kernel retires as many instructions in all three windows,
// run 2's windows overlap by at least 75 % of each, and each core's IPC in run 2 is at least
// 90 % of run 1's. Prints the figures per core and run, with the D-side L1 misses (MSHR
// allocations, ib_cl_mon_if) in each window.
class ib_cl_ipc_test extends ib_cl_test;

  localparam real TargetShare = 0.90;  // of the single-core figure
  localparam real MinOverlap = 0.75;  // run 2's windows overlap, share of each
  localparam int unsigned MemLatency = 20;
  localparam int unsigned CntSlack = 8;  // instructions between the counter reads and the window
  // csrrs rd, mcycle, x0 (CSRR rd, mcycle) with any rd
  localparam bit [31:0] CsrReadMask = 32'hffff_f07f;
  localparam bit [31:0] McycleRead = 32'hb000_2073;

  ib_mem_image cimg[2];
  string img_dir;
  // The measurement window of each core in the current run
  int unsigned n_mcycle[2];  // mcycle-read records seen
  longint unsigned t_begin[2];
  longint unsigned t_end[2];
  longint unsigned n_insn[2];
  longint unsigned n_miss[2];  // D-side L1 misses (MSHR allocations) in the window
  virtual ib_cl_mon_if mvif;

  function new(virtual ib_cl_if vif, ib_axi_pkg::ib_axi_vif axi_vifs[$], virtual ib_cl_mon_if mvif);
    super.new(vif, axi_vifs);
    this.mvif  = mvif;
    max_cycles = 2_000_000;
  endfunction

  virtual function void cycle_hook();
    ib_pkg::ib_retire_t r[2];
    if (vif.rst_n !== 1'b1) return;
    for (int c = 0; c < 2; c++) begin
      r = (c == 0) ? vif.ret0 : vif.ret1;
      if (n_mcycle[c] == 1 && mvif.miss[c] === 1'b1) n_miss[c]++;
      for (int s = 0; s < 2; s++) begin
        if (r[s].kind != ib_pkg::RET_INSN) continue;
        if (n_mcycle[c] == 1) n_insn[c]++;
        if ((r[s].insn & CsrReadMask) == McycleRead) begin
          if (n_mcycle[c] == 0) t_begin[c] = vif.cycle;
          if (n_mcycle[c] == 1) t_end[c] = vif.cycle;
          n_mcycle[c]++;
        end
      end
    end
  endfunction

  function bit load_core_image(int c);
    string path = $sformatf("%s/c%0d", img_dir, c);
    cimg[c] = new();
    if (!cimg[c].load_vmem({path, ".vmem"}) || !cimg[c].load_syms({path, ".sym"})) begin
      fail($sformatf("image %s not found", path));
      return 1'b0;
    end
    foreach (cimg[c].bytes[a]) begin
      if (ib_pkg::ib_region(cfg, a) != ib_pkg::REGION_AXIMEM) begin
        fail($sformatf("image %s has a byte outside AXI memory at %h", path, a));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A run of the cores in mask: both images in the AXI memory (cleared first) and the coherence
  // checker's initial memory, new checkers, the model of each running core loaded and reset to
  // cl_boot, the measurement windows cleared.
  function void load_run(bit [1:0] mask);
    ram.clear();
    init_mem = new();
    coh      = new(init_mem);
    for (int c = 0; c < 2; c++) begin
      foreach (cimg[c].bytes[a]) begin
        ram.write8(a, cimg[c].bytes[a]);
        init_mem.write8(a, cimg[c].bytes[a]);
      end
      chk[c]             = new(c, cfg, vif, coh);
      chk[c].tohost      = cimg[c].sym("tohost");
      chk[c].result_base = cimg[c].sym("tb_result");
      chk[c].priv_base   = cimg[c].sym("cl_boot");
      chk[c].priv_size   = cimg[c].sym("__stack_top") - cimg[c].sym("cl_boot");
      if (mask[c]) chk[c].model_load(cfg_id, cimg[c].sym("cl_boot"), vif.hart_id + c, cimg[c]);
      n_mcycle[c] = 0;
      n_insn[c]   = 0;
      n_miss[c]   = 0;
    end
    run_mask = mask;
  endfunction

  // IPC of core c's window; fails unless the window was seen and the program's counters agree.
  function real window_ipc(int c, string run_name);
    longint unsigned cyc = t_end[c] - t_begin[c];
    longint          d_insn = longint'(chk[c].result[0]) - longint'(n_insn[c]);
    longint          d_cyc = longint'(chk[c].result[1]) - longint'(cyc);
    string           msg;
    if (n_mcycle[c] != 2 || cyc == 0) begin
      fail($sformatf("%s: core %0d: %0d mcycle reads retired, 2 expected", run_name, c, n_mcycle[c]
           ));
      return 0.0;
    end
    msg = $sformatf(
        "%s: core %0d: %0d instructions in %0d cycles (cycles %0d to %0d): IPC %.3f",
        run_name,
        c,
        n_insn[c],
        cyc,
        t_begin[c],
        t_end[c],
        real'(n_insn[c]) / real'(cyc)
    );
    $display("[cl] %s; %0d D-side L1 misses; program's counters: %0d instructions, %0d cycles",
             msg, n_miss[c], chk[c].result[0], chk[c].result[1]);
    check(d_insn >= 0 && d_insn <= CntSlack, $sformatf(
          "%s: core %0d: minstret delta %0d, %0d instructions retired in the window",
          run_name,
          c,
          chk[c].result[0],
          n_insn[c]
          ));
    check((d_cyc < 0 ? -d_cyc : d_cyc) * 100 <= longint'(cyc), $sformatf(
          "%s: core %0d: mcycle delta %0d, %0d cycles between the records",
          run_name,
          c,
          chk[c].result[1],
          cyc
          ));
    return real'(n_insn[c]) / real'(cyc);
  endfunction

  virtual task run();
    longint unsigned t0;
    longint unsigned n_solo;
    real             ipc_solo;
    real             ipc      [2];
    string           msg;
    prog = "cl_ipc";
    if (!$value$plusargs("CL_IMG_DIR=%s", img_dir)) img_dir = ".";
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    power_on();
    mem_setup();
    foreach (mem[i]) mem[i].cfg.set_fixed_latency(MemLatency);
    foreach (mem[i]) mem[i].run();
    if (!load_core_image(0) || !load_core_image(1)) begin
      finish();
      return;
    end
    vif.boot_addr = '{cimg[0].sym("cl_boot"), cimg[1].sym("cl_boot")};
    // Run 1: core 0 alone.
    load_run(2'b01);
    release_reset(20, 2'b01, t0);
    run_loop(t0);
    if (errors.size() == 0) begin
      ipc_solo = window_ipc(0, "run 1, core 0 alone");
      n_solo   = n_insn[0];
    end
    // Run 2: both cores, after a reset of every domain with the images reloaded.
    if (errors.size() == 0) begin
      @(negedge vif.clk);
      vif.rst_n        = 1'b0;
      vif.dbg_rst_n    = 1'b0;
      vif.wdt_rst_n    = 1'b0;
      vif.fetch_enable = 2'b00;
      load_run(2'b11);
      release_reset(20, 2'b11, t0);
      run_loop(t0);
    end
    repeat (DeferDrain) @(negedge vif.clk);
    if (errors.size() == 0) begin
      longint unsigned lo = (t_begin[0] > t_begin[1]) ? t_begin[0] : t_begin[1];
      longint unsigned hi = (t_end[0] < t_end[1]) ? t_end[0] : t_end[1];
      longint unsigned ov = (hi > lo) ? hi - lo : 0;
      for (int c = 0; c < 2; c++) ipc[c] = window_ipc(c, "run 2, both cores");
      for (int c = 0; c < 2; c++) begin
        check(n_insn[c] == n_solo, $sformatf(
              "core %0d: %0d instructions in the kernel with both cores, %0d alone",
              c,
              n_insn[c],
              n_solo
              ));
        check(real'(ov) >= MinOverlap * real'(t_end[c] - t_begin[c]), $sformatf(
              "run 2: the windows overlap by %0d cycles, core %0d's lasts %0d",
              ov,
              c,
              t_end[c] - t_begin[c]
              ));
        check(chk[c].n_priv != 0, $sformatf("core %0d: no access to its private data", c));
      end
      check(vif.id_hi_seen !== 1'b1, "an AXI ID above 15 on the L2's master");
      check(vif.asserts_on === 1'b1, "the simulation's assertions are not on");
      check(vif.periph_reqs == 0, $sformatf("%0d peripheral requests", vif.periph_reqs));
      msg = $sformatf(
          "two-core IPC: core 0 %.3f (%.1f %%), core 1 %.3f (%.1f %%)",
          ipc[0],
          100.0 * ipc[0] / ipc_solo,
          ipc[1],
          100.0 * ipc[1] / ipc_solo
      );
      $display("[cl] %s of the single-core %.3f (target at least %.0f %%); overlap %0d cycles",
               msg, ipc_solo, 100.0 * TargetShare, ov);
      for (int c = 0; c < 2; c++) begin
        check(ipc[c] >= TargetShare * ipc_solo, $sformatf(
              {
                "core %0d: IPC %.3f with both cores running, %.1f %% of the single-core %.3f ",
                "(target at least %.0f %%)"
              },
              c,
              ipc[c],
              100.0 * ipc[c] / ipc_solo,
              ipc_solo,
              100.0 * TargetShare
              ));
      end
      for (int c = 0; c < 2; c++) begin
        $display("[cl] core %0d: %0d records checked by model %0d, %0d of them to its own data", c,
                 chk[c].n_ret, c, chk[c].n_priv);
      end
      foreach (mem[i]) begin
        $display("[cl] AXI port %0d: %0d read bursts, %0d write bursts", i, mem[i].drv.n_reads,
                 mem[i].drv.n_writes);
      end
    end
    finish();
  endtask

endclass : ib_cl_ipc_test
