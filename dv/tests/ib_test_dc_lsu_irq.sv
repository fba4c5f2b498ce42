// ib_test_dc_lsu_irq: the programs of ib_test_dc_lsu (same profiles and memory timings, no AXI
// device accesses) with interrupts arriving at random during their misses, fills and
// write-backs: ib_irq_stim drives every source (levels held until served or dropped, pulses),
// the program enables the interrupt controller at random (mode, priority, enable per source),
// the handler returns without touching memory (profiles 0 and 2) or is the nesting handler that
// saves mepc and mstatus on its DTCM stack and reads the controller (profiles 1 and 3). An
// interrupt taken with a load in ME waiting for the D-cache, or in EX with its read in flight,
// flushes it; the load executes again after the handler. The reference model checks every
// retired instruction (the interrupted load's value included), ib_irq_checker every take
// against the controller model, the interrupted program's progress (ProgressLimit) and the
// latency of every source that could be taken at once against requirement 3's 20 cycles.
class ib_test_dc_lsu_irq extends ib_test_dc_lsu;

  // Progress of the interrupted program: cycles between two of its retirements.
  localparam int unsigned ProgressLimit = 20_000;
  // Latency bound of a take (from the pin to the handler's first instruction): requirement 3.
  localparam int unsigned LatLimit = 20;

  ib_irq_checker   chk;
  ib_irq_stim      stim;
  longint unsigned takes0;  // takes before the current program

  function new(ib_tb_vifs vifs);
    super.new(vifs, "dc_lsu_irq");
  endfunction

  function void configure();
    env.periph.cfg.late_pct = 0;
    chk                     = new(vifs.probe, vifs.irq, env.cfg);
    stim                    = new(vifs.probe, vifs.irq, env.cfg.IrqSources);
  endfunction

  function ib_gen_pkg::ib_rand_prog make(int unsigned p);
    ib_gen_pkg::ib_rand_prog g = super.make(p);
    int unsigned n = env.cfg.IrqSources;
    bit [31:0] page = env.cfg.LocalBase + (ib_pkg::LPAGE_IRQ << ib_pkg::IbLocalPageLog2);
    bit [63:0] en = {$urandom, $urandom};
    bit [63:0] md = {$urandom, $urandom};
    bit [2:0] pr[64];
    g.axi_dev     = 32'h0;
    g.periph_base = env.cfg.PeriphBase;
    // mnstatus.NMIE set at the start (interrupts are taken only with it set); no NMI is raised.
    g.nmi_vector  = env.cfg.NmiVector;
    g.irq_stack   = env.cfg.DtcmBase + 32'h1800;
    g.irq_en      = 1'b1;
    g.irq_page    = page;
    g.irq_sources = n;
    g.w_irqreg    = 1;
    g.w_mie       = 1;
    g.w_wfi       = 1;
    g.irq_nest    = (p % 2 == 1);
    g.irq_window  = 6;
    en |= $urandom;
    en[0] = 1'b1;
    foreach (pr[i]) pr[i] = 3'($urandom);
    if (pr[0] == 0) pr[0] = 3'd1;
    g.irq_prio0 = {1'b0, pr[0]};
    g.irq_mode0 = md[0];
    g.irq_init.delete();
    for (int w = 0; w < (n + 31) / 32; w++) begin
      g.irq_init.push_back(page + 'h010 + 4 * w);
      g.irq_init.push_back(en[32*w+:32]);
      g.irq_init.push_back(page + 'h040 + 4 * w);
      g.irq_init.push_back(md[32*w+:32]);
    end
    for (int w = 0; w < (n + 7) / 8; w++) begin
      bit [31:0] v = '0;
      for (int k = 0; k < 8; k++) v[4*k+:3] = pr[8*w+k];
      g.irq_init.push_back(page + 'h080 + 4 * w);
      g.irq_init.push_back(v);
    end
    g.irq_init.push_back(page + 'h050);
    g.irq_init.push_back(32'h3);  // MER: ME, HIE
    return g;
  endfunction

  task start_stimulus();
    chk.progress_limit = ProgressLimit;
    chk.limit          = LatLimit;
    stim.rate          = 60;
    fork
      chk.run();
      stim.run();
    join_none
  endtask

  task run_one(int unsigned p, output int code);
    stim.enable = 1'b1;
    // The program, or the checker's first failure; the inner fork keeps "disable fork" from
    // reaching the environment's processes.
    fork
      begin
        fork
          run_program(ProgCycles, code);
          begin
            while (!chk.failed && !env.sb.tohost_seen) vifs.core_cr.wait_clks(16);
          end
        join_any
        disable fork;
      end
    join
    stim.enable = 1'b0;
    if (chk.failed) fail(chk.fail_msg);
  endtask

  function void program_done(int unsigned p);
    note($sformatf("program %0d: %0d external interrupts taken", p, chk.n_takes - takes0));
    check(chk.n_takes - takes0 > 20, "fewer than 20 external interrupts taken");
    takes0 = chk.n_takes;
  endfunction

  function void all_done();
    note(chk.report());
    check(chk.n_lat > 0, "no latency measured");
  endfunction

endclass : ib_test_dc_lsu_irq
