// ib_test_dc_ftl_ipc: the FTL kernel with its data in AXI memory (program dc_ftl_kernel: the
// code of ftl_kernel in ITCM; mapping table, CRC tables, bitmap, requests, descriptors and the
// stack in AXI memory, built before the measured region, so the D-cache is warm). The data
// master's memory model answers at a fixed latency of 20 cycles. Printed: IPC = minstret /
// mcycle over the kernel (result words 0 and 1); the program checks its CRCs. The requirement's
// IPC target is stated for data in DTCM (ftl_ipc); this figure has no target of its own.
class ib_test_dc_ftl_ipc extends ib_test_base;

  function new(ib_tb_vifs vifs);
    super.new("dc_ftl_ipc", vifs);
    max_cycles = 4_000_000;
  endfunction

  function void configure();
    env.axi_d.cfg.set_fixed_latency(20);
  endfunction

  task body();
    int  code;
    real ipc;
    reset_dut();
    void'(load_program("dc_ftl_kernel"));
    if (errors.size() != 0) return;
    run_program(max_cycles - 1000, code);
    if (code != 0) begin
      fail($sformatf("exit code %0d", code));
      return;
    end
    check(result(1) != 0, "mcycle delta is zero");
    if (result(1) == 0) return;
    ipc = real'(result(0)) / real'(result(1));
    note($sformatf(
         "FTL kernel, data in AXI memory (warm D-cache): %0d instructions in %0d cycles: IPC %.3f",
         result(
             0
         ),
         result(
             1
         ),
         ipc
         ));
    note($sformatf("%0d AXI reads, %0d AXI writes", env.axi_d.drv.n_reads, env.axi_d.drv.n_writes));
  endtask

endclass : ib_test_dc_ftl_ipc
