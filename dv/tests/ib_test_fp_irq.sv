// ib_test_fp_irq: the random interrupt programs of ib_test_irq_rand (nesting handlers, vectored
// and direct mtvec, NMIs in one profile, WFI, device accesses) with FP segments mixed in, so that
// interrupts and NMIs arrive while FP ops are in flight: every committed op's completion record
// must still come and match the model, and the interrupt latency bound of the checker (20
// cycles) holds with FP ops in flight. Only with the FP unit (ftl).
class ib_test_fp_irq extends ib_test_irq_rand;

  function new(ib_tb_vifs vifs);
    super.new(vifs);
    name = "fp_irq";
  endfunction

  function ib_gen_pkg::ib_rand_prog make(int unsigned profile);
    ib_gen_pkg::ib_rand_prog g = super.make(profile);
    g.fp_en        = 1'b1;
    g.w_fp         = 24;
    g.w_fp_int     = 8;
    g.w_fp_mem     = 8;
    g.w_fp_csr     = 4;
    g.w_fp_special = 4;
    g.w_fp_exc     = 2;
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
    check(env.sb.n_fp_late > 500, "fewer than 500 late completions");
    check(env.fp_cov != null, "no FP coverage");
  endtask

endclass : ib_test_fp_irq
