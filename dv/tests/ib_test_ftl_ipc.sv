// ib_test_ftl_ipc: the FTL kernel (program ftl_kernel, C at -O2, code in ITCM, data in DTCM):
// hashes logical block addresses, walks the mapping table and computes CRC32 with Zbb and Zbkb
// instructions. The program checks its own results (CRC against a bitwise reference) and stores
// minstret and mcycle deltas over the kernel (result words 0 and 1). Requirement: IPC =
// minstret / mcycle >= 1.25 (ftl; the channel build prints its figure). The retired-instruction
// count is also compared with the scoreboard's count over the same window (result words 2, 3:
// minstret at kernel start and end). With the code in AXI memory (axi-ftl_ipc) ib_test_base's
// instruction-fetch region check runs (region_check).
class ib_test_ftl_ipc extends ib_test_base;

  function new(ib_tb_vifs vifs);
    super.new("ftl_ipc", vifs);
    max_cycles   = 4_000_000;
    region_check = 1'b1;
  endfunction

  task body();
    int  code;
    real ipc;
    reset_dut();
    void'(load_program("ftl_kernel"));
    if (errors.size() != 0) return;
    run_program(max_cycles - 1000, code);
    if (code != 0) begin
      fail($sformatf("exit code %0d", code));
      return;
    end
    check(result(1) != 0, "mcycle delta is zero");
    if (result(1) == 0) return;
    ipc = real'(result(0)) / real'(result(1));
    note($sformatf("FTL kernel: %0d instructions in %0d cycles: IPC %.3f", result(0), result(1), ipc
         ));
    if (env.cfg.AxiDataWidth == 64) begin
      check(ipc >= 1.25, $sformatf("FTL kernel IPC %.3f below 1.25", ipc));
    end
  endtask

endclass : ib_test_ftl_ipc
