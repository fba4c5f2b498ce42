// ib_test_ic_uncached: program ic_uncached: code in the AXI device region (uncached fetch)
// called from AXI memory. Every read of the region must be a single transfer (checked by the
// instruction-master checker on each one), and no line is allocated: each of the DEV_CALLS (4)
// calls fetches the function again, and each of its loop's DEV_ITERS (5) iterations the loop
// again, so at least 4 x (function + 4 x loop) bytes / bus width transfers are seen.
class ib_test_ic_uncached extends ib_test_ic_base;

  function new(ib_tb_vifs vifs);
    super.new("ic_uncached", "ic_uncached", vifs);
    // The program is short (1,483 cycles in make test-top-channel-axi-ic_uncached, about 1,100
    // to 1,400 in ftl); a fetch that never completes ends the test at this cycle limit instead of
    // at the I-cache tests' 2,000,000 cycles.
    max_cycles = 100_000;
  endfunction

  function void final_checks();
    int unsigned bus = vifs.axi_i.bus_bytes;
    int unsigned fn_bytes = sym("dev_fn_end") - sym("dev_fn");
    int unsigned loop_bytes = sym("dev_loop_end") - sym("dev_loop");
    int unsigned need = 4 * (fn_bytes + 4 * loop_bytes) / bus;
    note($sformatf(
         "%0d uncached transfers from the AXI device region (at least %0d expected)",
         env.ifetch_mon.n_ar_dev,
         need
         ));
    check(env.ifetch_mon.n_ar_dev >= need, $sformatf(
          "%0d uncached transfers, at least %0d expected (no allocation)",
          env.ifetch_mon.n_ar_dev,
          need
          ));
  endfunction

  task body();
    reset_dut();
    if (!load()) return;
    run_ic();
  endtask

endclass : ib_test_ic_uncached
