// ib_test_irq_rand: random interrupts against the interrupt-controller model (ib_irq_checker)
// and the reference model. Each program configures the controller at random (mode, priority
// and enable per source, master enable with hardware inputs), enables MEIE and MIE, and runs
// random segments with controller register writes and reads, MIE off and on, WFI, AMOs,
// device accesses and divides; the interrupt handler (direct or vectored mtvec) re-enables MIE
// for a few instructions with mepc and mstatus saved, so a higher priority preempts it
// (nesting). ib_irq_stim drives the pins: levels held until served or dropped early, pulses of
// one to three cycles, the wake-up source 0 (never disabled by the program) for WFI. NMIs at
// random in two profiles. The checker checks every external interrupt taken against the
// model, every page read, and the latency of every source that could be taken at once against
// 20 cycles (from the edge that samples the pin high to the handler's first instruction on the
// retirement port), for a first interrupt and for a preemption; the worst cases are printed. It
// also fails on a source taken again without a new edge, level or software set, and when the
// interrupted program retires nothing outside the handlers for ProgressLimit cycles; it prints
// the take cost of the handler (isolated takes).
// The peripheral agent answers in one cycle (a slower device adds its response time).
class ib_test_irq_rand extends ib_test_base;

  // Progress bound of the interrupted program (ib_irq_checker): cycles between two retirements
  // outside the handlers. The densest profiles keep the core in handlers for up to about 9,000
  // cycles at a time (the worst gap is printed); a request served without end holds it there for
  // the whole program.
  localparam int unsigned ProgressLimit = 20_000;

  ib_irq_checker chk;
  ib_irq_stim    stim;
  ib_nmi_stim    nmi;

  function new(ib_tb_vifs vifs);
    super.new("irq_rand", vifs);
    // Per program about four times the longest measured (37,700 cycles, channel), in all
    // about six times the run (70,100 cycles, ftl; channel 64,500).
    max_cycles = 400_000;
  endfunction

  function void configure();
    env.periph.cfg.late_pct = 0;
    chk                     = new(vifs.probe, vifs.irq, env.cfg);
    stim                    = new(vifs.probe, vifs.irq, env.cfg.IrqSources);
    nmi                     = new(vifs.probe, vifs.irq, vifs.periph);
  endfunction

  virtual function ib_gen_pkg::ib_rand_prog make(int unsigned profile);
    ib_gen_pkg::ib_rand_prog g = tcm_prog(32'h8000);
    int unsigned n = env.cfg.IrqSources;
    bit [31:0] page = env.cfg.LocalBase + (ib_pkg::LPAGE_IRQ << ib_pkg::IbLocalPageLog2);
    bit [63:0] en = {$urandom, $urandom};
    bit [63:0] md = {$urandom, $urandom};
    bit [2:0] pr[64];
    g.periph_base = env.cfg.PeriphBase;
    g.nmi_vector  = env.cfg.NmiVector;
    g.irq_stack   = env.cfg.DtcmBase + 32'h1800;
    g.n_segments  = 400;
    g.irq_en      = 1'b1;
    g.irq_page    = page;
    // The handler reads HIGHEST after VECTOR: with a second request pending, HIGHEST names
    // another source than VECTOR (the model's prediction is compared on the bus).
    g.irq_rd_high = 1'b1;
    g.irq_sources = n;
    g.w_irqreg    = 4;
    g.w_irqread   = 4;
    g.w_mie       = 3;
    g.w_wfi       = 2;
    g.w_amo       = 4;
    g.w_dev       = 3;
    en |= $urandom;  // mostly enabled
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
    stim.rate  = 40;
    nmi.enable = 1'b0;
    case (profile % 4)
      1: begin
        g.irq_vectored = 1'b1;
        g.irq_nest     = 1'b1;
        g.irq_window   = 8;
      end
      2: begin
        g.irq_nest   = 1'b1;
        g.irq_window = 12;
        // Nesting with NMIs, at the rate of the other profiles. A take with this handler costs
        // about 75 cycles (entry, the claim read and five serializing CSR writes); at rates 25
        // and 32 the requests outran the handler in ftl and the program retired nothing but
        // handler code (every take still matched the model).
        stim.rate    = 40;
      end
      3: begin
        g.irq_vectored = 1'b1;
        g.irq_nest     = 1'b1;
        g.w_muldiv     = 20;
        g.w_lineup     = 12;
      end
      default: ;
    endcase
    return g;
  endfunction

  task body();
    int unsigned n = 4;
    void'($value$plusargs("RAND_PROGS=%d", n));
    if (n > 4) max_cycles = max_cycles * n / 4;
    fork
      chk.run();
      stim.run();
      nmi.run();
    join_none
    chk.progress_limit = ProgressLimit;
    for (
        int unsigned p = 0; p < n && errors.size() == 0 && env.failure() == "" && !chk.failed; p++
    ) begin
      ib_gen_pkg::ib_rand_prog g = make(p);
      ib_mem_image             img = g.generate_program();
      int                      code;
      longint unsigned         t0 = chk.n_takes;
      longint unsigned         n0 = env.sb.n_insn;
      reset_dut();
      load_image(img);
      if (errors.size() != 0) return;
      stim.enable = 1'b1;
      nmi.enable  = (p % 4 == 2);
      // The program, or the checker's first failure; the inner fork keeps "disable fork" from
      // reaching the environment's processes.
      fork
        begin
          fork
            run_program(150_000, code);
            begin
              while (!chk.failed && !env.sb.tohost_seen) vifs.core_cr.wait_clks(16);
            end
          join_any
          disable fork;
        end
      join
      stim.enable = 1'b0;
      nmi.enable  = 1'b0;
      if (chk.failed) break;
      env.sb.check_no_unclaimed_device_access();
      note($sformatf(
           "program %0d: %0d instructions retired, %0d external interrupts taken",
           p,
           env.sb.n_insn - n0,
           chk.n_takes - t0
           ));
      check(chk.n_takes - t0 > 10, "fewer than 10 external interrupts taken");
    end
    if (chk.failed) fail(chk.fail_msg);
    note(chk.report());
    note(chk.cost_report());
    check(chk.n_lat > 0, "no latency measured");
    check(chk.model.max_depth >= 2, "no nested interrupt");
  endtask

endclass : ib_test_irq_rand
