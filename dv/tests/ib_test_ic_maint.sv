// ib_test_ic_maint: program ic_maint (code in AXI memory). On each request n of the program the
// test rewrites the first instruction of ic_patch_fn to "addi a0, zero, n" in the AXI memory
// model and in the reference model, as another agent writing the code memory would; the program
// then makes the new code visible by FENCE.I, invalidate-all (mcachectl), line invalidate
// (micinval) or with the I-cache disabled, and the scoreboard checks every instruction it runs
// against the rewritten memory. The test checks that every rewrite was requested.
class ib_test_ic_maint extends ib_test_ic_base;

  int unsigned n_patches;

  function new(ib_tb_vifs vifs);
    super.new("ic_maint", "ic_maint", vifs);
  endfunction

  function void on_request(bit [31:0] r);
    bit [31:0] a = sym("ic_patch_fn");
    // addi a0, zero, r
    bit [31:0] insn = {r[11:0], 5'd0, 3'b000, 5'd10, 7'b0010011};
    for (int i = 0; i < 4; i++) begin
      env.ext_mem.write8(a + i, insn[8*i+:8]);
      ib_ref_dpi_pkg::ib_ref_mem_write8(a + i, insn[8*i+:8]);
    end
    n_patches++;
    note($sformatf("ic_patch_fn rewritten to return %0d", r));
  endfunction

  function void final_checks();
    check(n_patches == 5, $sformatf("%0d rewrites requested, 5 expected", n_patches));
    // Every call after a rewrite needs a fill of the line: at least the warm-up fill and one
    // per visible rewrite with the cache enabled (FENCE.I, invalidate-all, line invalidate,
    // FENCE.I after the enable).
    check(env.ifetch_mon.n_ar_mem >= 5, $sformatf("only %0d line reads", env.ifetch_mon.n_ar_mem));
    // With the I-cache disabled the two calls are fetched with single transfers.
    check(env.ifetch_mon.n_ar_single >= 2, $sformatf(
          "%0d single transfers into AXI memory while the I-cache was disabled",
          env.ifetch_mon.n_ar_single
          ));
  endfunction

  task body();
    reset_dut();
    if (!load()) return;
    run_ic();
  endtask

endclass : ib_test_ic_maint
