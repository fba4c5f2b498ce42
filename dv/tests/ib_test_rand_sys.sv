// ib_test_rand_sys: constrained-random programs with the system features under the
// reference-model scoreboard: AMOs and LR/SC on the DTCM (with misaligned AMOs and AMOs outside
// the DTCM), peripheral-port loads and stores with late responses, and NMIs at random cycles
// or in the cycle a peripheral access is on the bus (the NMI handler returns with MNRET).
// As "rand_pmp" the programs also set random PMP entries (entry 0 over the code, the others
// OFF, TOR, NA4 or NAPOT over the data window, some locked), switch between M and U mode,
// use MPRV with MPP = U and rewrite PMP entries; the model predicts every access fault.
// rand_pmp programs 4 to 7 add Smepmp (mseccfg): 4 MML with RLB kept set, 5 MML and MMWP with
// RLB cleared, 6 MML with RLB cleared, 7 MMWP alone with RLB kept set and toggled at random;
// all four also write mseccfg at random (RLB set and clear, attempts to clear MML and MMWP).
// +RAND_PROGS=<n> programs (default 4, rand_pmp 8), one knob profile each. Checks besides the scoreboard's:
// every peripheral access seen on the bus belongs to a retired instruction (none performed
// twice), NMIs were taken in every program with NMI stimulus, and some of them while a device
// access was outstanding.
class ib_test_rand_sys extends ib_test_base;

  bit pmp;
  ib_nmi_stim nmi;

  function new(ib_tb_vifs vifs, bit pmp = 1'b0);
    super.new(pmp ? "rand_pmp" : "rand_sys", vifs);
    this.pmp   = pmp;
    // Per program about six times the longest measured (26,000 cycles, rand_pmp), in all about
    // seven times the longest run (70,000 cycles, rand_pmp; rand_sys 23,500).
    max_cycles = 500_000;
  endfunction

  function void configure();
    env.periph.cfg.late_pct = 30;
    env.periph.cfg.late_min = 2;
    env.periph.cfg.late_max = 12;
    nmi                     = new(vifs.probe, vifs.irq, vifs.periph);
  endfunction

  function ib_gen_pkg::ib_rand_prog make(int unsigned profile);
    ib_gen_pkg::ib_rand_prog g = tcm_prog(32'h8000);
    g.periph_base = env.cfg.PeriphBase;
    g.nmi_vector  = env.cfg.NmiVector;
    g.n_segments  = 400;
    g.w_amo       = 10;
    g.w_dev       = 6;
    if (pmp) begin
      g.pmp_en      = 1'b1;
      g.pmp_regions = env.cfg.PmpRegions;
      g.w_priv      = 8;
      g.w_mprv      = 5;
      g.w_pmp       = 4;
      if (profile >= 4) begin
        g.sec_mml  = (profile % 4) != 3;
        g.sec_mmwp = (profile % 4) == 1 || (profile % 4) == 3;
        g.sec_rlb  = (profile % 4) == 0 || (profile % 4) == 3;
        g.w_seccfg = 2;
      end
    end
    nmi.trigger_dev = 1'b0;
    nmi.gap_min     = 20;
    nmi.gap_max     = 400;
    case (profile % 4)
      1: begin  // AMO heavy, dense NMIs
        g.w_amo     = 30;
        nmi.gap_min = 5;
        nmi.gap_max = 60;
      end
      2: begin  // device heavy, NMI on the bus request
        g.w_dev         = 30;
        nmi.trigger_dev = 1'b1;
        nmi.gap_max     = 200;
      end
      3: begin
        g.w_exc = 15;
        g.w_csr = 10;
      end
      default: ;
    endcase
    return g;
  endfunction

  task body();
    int unsigned n = pmp ? 8 : 4;
    void'($value$plusargs("RAND_PROGS=%d", n));
    if (n > 4) max_cycles = max_cycles * n / 4;
    fork
      nmi.run();
    join_none
    for (int unsigned p = 0; p < n && errors.size() == 0 && env.failure() == ""; p++) begin
      ib_gen_pkg::ib_rand_prog g = make(p);
      ib_mem_image             img = g.generate_program();
      int                      code;
      longint unsigned         n0 = env.sb.n_insn;
      longint unsigned         x0 = env.sb.n_nmi;
      int unsigned             d0 = nmi.n_during_dev;
      int unsigned             r0 = env.periph.mon.n_reads + env.periph.mon.n_writes;
      reset_dut();
      load_image(img);
      if (errors.size() != 0) return;
      nmi.enable = 1'b1;
      run_program(150_000, code);
      nmi.enable = 1'b0;
      env.sb.check_no_unclaimed_device_access();
      note($sformatf(
           "program %0d: %0d instructions generated, %0d retired, %0d NMIs taken (%0d raised during a device access), %0d peripheral accesses",
           p,
           g.n_insn,
           env.sb.n_insn - n0,
           env.sb.n_nmi - x0,
           nmi.n_during_dev - d0,
           env.periph.mon.n_reads + env.periph.mon.n_writes - r0
           ));
      check(env.sb.n_insn - n0 > 100, "fewer than 100 instructions retired");
      check(env.sb.n_nmi - x0 > 0, "no NMI taken");
      if (p % 4 == 2) check(nmi.n_during_dev - d0 > 0, "no NMI raised during a device access");
    end
    note($sformatf(
         "%0d instructions, %0d exceptions, %0d NMIs, %0d device faults without a bus cycle",
         env.sb.n_insn,
         env.sb.n_exc,
         env.sb.n_nmi,
         env.sb.n_nobus_faults
         ));
  endtask

endclass : ib_test_rand_sys
