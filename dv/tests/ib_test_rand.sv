// ib_test_rand: constrained-random programs (ib_rand_prog) under the reference-model scoreboard.
// +RAND_PROGS=<n> programs (default 4), each with its own knob profile: balanced; pairing and
// hazard heavy without exceptions; compressed and branch heavy; exception and CSR heavy. Each is
// loaded by backdoor after a reset and runs to its tohost store.
class ib_test_rand extends ib_test_base;

  // Cycle limits (a hang ends at them, well within the wall-clock limit of an unoptimized
  // build): per program about ten times the longest measured (4,500 cycles, ftl and channel),
  // and in all (14,200 cycles for the four programs).
  localparam int unsigned ProgCycles = 50_000;

  function new(ib_tb_vifs vifs);
    super.new("rand", vifs);
    max_cycles = 200_000;
  endfunction

  virtual function ib_gen_pkg::ib_rand_prog make(int unsigned profile);
    ib_gen_pkg::ib_rand_prog g = tcm_prog(32'h8000);
    g.n_segments = 400;
    case (profile % 4)
      1: begin
        g.allow_exc = 1'b0;
        g.w_pair    = 30;
        g.w_mem     = 20;
        g.w_muldiv  = 12;
      end
      2: begin
        g.w_rvc   = 30;
        g.w_brfwd = 20;
        g.w_loop  = 10;
        g.w_call  = 8;
      end
      3: begin
        g.w_exc = 20;
        g.w_csr = 15;
      end
      default: ;
    endcase
    return g;
  endfunction

  task body();
    int unsigned n = 4;
    void'($value$plusargs("RAND_PROGS=%d", n));
    if (n > 4) max_cycles = max_cycles * n / 4;
    for (int unsigned p = 0; p < n && errors.size() == 0 && env.failure() == ""; p++) begin
      ib_gen_pkg::ib_rand_prog g = make(p);
      ib_mem_image             img = g.generate_program();
      int                      code;
      longint unsigned         n0 = env.sb.n_insn;
      reset_dut();
      load_image(img);
      if (errors.size() != 0) return;
      run_program(ProgCycles, code);
      note($sformatf(
           "program %0d: %0d instructions generated, %0d retired", p, g.n_insn, env.sb.n_insn - n0
           ));
      check(env.sb.n_insn - n0 > 100, "fewer than 100 instructions retired");
    end
    note($sformatf(
         "%0d instructions, %0d dual-issue cycles, %0d exceptions",
         env.sb.n_insn,
         env.sb.n_dual,
         env.sb.n_exc
         ));
  endtask

endclass : ib_test_rand
