// ib_test_trace_rand: the constrained-random programs of "rand" (four profiles: balanced;
// pairing and hazard heavy; compressed and branch heavy; exception and CSR heavy) under the
// reference-model scoreboard with the instruction trace checked window by window
// (ib_trace_checker, stop-when-full mode, TRSYNC.PERIOD 32 in two profiles and 0 in one).
// +RAND_PROGS=<n> programs (default 4).
class ib_test_trace_rand extends ib_test_trace_base;

  function new(ib_tb_vifs vifs);
    super.new("trace_rand", vifs);
    max_cycles = 4_000_000;
  endfunction

  function ib_gen_pkg::ib_rand_prog make(int unsigned profile);
    ib_gen_pkg::ib_rand_prog g = tcm_prog(32'h8000);
    g.n_segments = 300;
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
        g.w_jalr  = 10;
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
    trace_objects();
    for (int unsigned p = 0; p < n && errors.size() == 0 && env.failure() == ""; p++) begin
      ib_gen_pkg::ib_rand_prog g = make(p);
      ib_mem_image             img = g.generate_program();
      int                      code;
      longint unsigned         n0 = env.sb.n_insn;
      tr.ops.cfg.stop_when_full = 1'b1;
      tr.ops.cfg.period         = (p % 4 == 1) ? 0 : (p % 2 == 0 ? 32 : 64);
      trace_run(img, 1_000_000, code);
      note($sformatf(
           "program %0d: %0d instructions generated, %0d retired", p, g.n_insn, env.sb.n_insn - n0
           ));
      check(env.sb.n_insn - n0 > 100, "fewer than 100 instructions retired");
    end
    note(tr.report());
  endtask

endclass : ib_test_trace_rand
