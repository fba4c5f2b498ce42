// ib_test_ic_rand: constrained-random programs (ib_rand_prog) with their code in AXI memory,
// fetched through the I-cache from the memory model at random latency (1 to 40 cycles) with
// reordering, beat gaps and AR backpressure, under the reference-model scoreboard. Three
// profiles (balanced; pairing and hazard heavy; compressed and branch heavy) of up to 32 KiB of
// code, larger than the channel configuration's cache. Exceptions are left out: the
// generator's handler reads the trapping instruction with a load, and loads from AXI memory
// need the D-cache; for the same reason the programs make no loads of their own code. Each
// program runs after a reset (cold cache). Every instruction-master read must lie in a line of
// the program or the next one (ib_test_base's instruction-fetch region check, region_check).
class ib_test_ic_rand extends ib_test_base;

  function new(ib_tb_vifs vifs);
    super.new("ic_rand", vifs);
    max_cycles   = 3_000_000;
    region_check = 1'b1;
  endfunction

  // Long memory latencies keep fills outstanding across redirects (up to four reads).
  function void configure();
    env.axi_i.cfg.lat_min = 1;
    env.axi_i.cfg.lat_max = 40;
  endfunction

  function ib_gen_pkg::ib_rand_prog make(int unsigned profile);
    ib_gen_pkg::ib_rand_prog g = new();
    g.base        = env.cfg.AxiMemBase;
    g.limit_bytes = 32'h8000;
    g.data_base   = env.cfg.DtcmBase + 32'h800;
    g.tohost_addr = env.cfg.DtcmBase + 32'h1000;
    g.n_segments  = 1200;
    g.allow_exc   = 1'b0;
    g.code_loads  = 1'b0;
    case (profile % 3)
      1: begin
        g.w_pair   = 30;
        g.w_mem    = 20;
        g.w_muldiv = 12;
      end
      2: begin
        g.w_rvc   = 30;
        g.w_brfwd = 20;
        g.w_loop  = 10;
        g.w_call  = 8;
        g.w_jalr  = 8;
      end
      default: ;
    endcase
    return g;
  endfunction

  task body();
    for (int unsigned p = 0; p < 3 && errors.size() == 0 && env.failure() == ""; p++) begin
      ib_gen_pkg::ib_rand_prog g = make(p);
      ib_mem_image             img = g.generate_program();
      int                      code;
      longint unsigned         n0 = env.sb.n_insn;
      int unsigned             r0 = env.ifetch_mon.n_ar_mem;
      reset_dut();
      load_image(img);
      if (errors.size() != 0) return;
      run_program(1_000_000, code);
      note($sformatf(
           "program %0d: %0d instructions generated, %0d retired, %0d line reads",
           p,
           g.n_insn,
           env.sb.n_insn - n0,
           env.ifetch_mon.n_ar_mem - r0
           ));
      check(env.sb.n_insn - n0 > 100, "fewer than 100 instructions retired");
    end
    note($sformatf(
         {
           "%0d instructions, %0d dual-issue cycles; m_axi_i: %0d reordered responses, ",
           "at most %0d reads outstanding"
         },
         env.sb.n_insn,
         env.sb.n_dual,
         env.ifetch_mon.n_reordered,
         env.ifetch_mon.max_outstanding
         ));
  endtask

endclass : ib_test_ic_rand
