// ib_test_fp_rand: constrained-random programs with FP instructions (ib_rand_prog with fp_en)
// under the reference-model scoreboard, which also checks every FP completion record against
// the model's result for its instruction. The four profiles of ib_test_rand (balanced; pairing
// and hazards without exceptions; compressed and branches; exceptions and CSRs) each get FP
// segments: FP-to-FP chains beside integer work and behind FDIV/FSQRT, FP-to-integer and
// integer-to-FP, FLW into FP ops and FP results into FSW (compressed forms too), fflags/frm/fcsr
// accesses behind FP ops, special operand values, and FS Off / reserved-rm traps where
// exceptions are allowed. Only with the FP unit (ftl).
class ib_test_fp_rand extends ib_test_rand;

  function new(ib_tb_vifs vifs);
    super.new(vifs);
    name = "fp_rand";
  endfunction

  function ib_gen_pkg::ib_rand_prog make(int unsigned profile);
    ib_gen_pkg::ib_rand_prog g = super.make(profile);
    g.fp_en        = 1'b1;
    g.n_segments   = 700;
    g.w_fp         = 50;
    g.w_fp_int     = 20;
    g.w_fp_mem     = 20;
    g.w_fp_csr     = 8;
    g.w_fp_special = 12;
    g.w_fp_exc     = 4;
    case (profile % 4)
      1: begin  // FP pairs and hazards
        g.w_fp     = 80;
        g.w_fp_int = 30;
        g.w_fp_mem = 30;
      end
      3: begin  // FP traps and CSRs
        g.w_fp_exc = 16;
        g.w_fp_csr = 20;
      end
      default: ;
    endcase
    return g;
  endfunction

  task body();
    if (!env.fp_iface || !env.cfg.HasFpu) begin
      fail("the DUT has no FP unit with its retirement interface (ftl with HasFpu only)");
      return;
    end
    super.body();
    note($sformatf(
         "%0d FP-unit ops retired, %0d with a late completion, %0d completion records matched",
         env.sb.n_fp_ops,
         env.sb.n_fp_late,
         env.sb.n_fp_done
         ));
    check(env.sb.n_fp_ops > 2000, "fewer than 2000 FP-unit ops retired");
    check(env.sb.n_fp_late > 1000, "fewer than 1000 late completions");
  endtask

endclass : ib_test_fp_rand
