// ib_test_irq_dc_xlat: interrupt latency behind exclusive accesses on non-cacheable AXI memory
// (requirement 3), with program irq_dc_x (cases in its header: an amoadd.w and an LR/SC
// increment on a memory attribute region) under the reference-model scoreboard. Memory timing,
// the takes (24 per case, raised 0 .. 23 cycles after each marker) and the latency count are
// ib_test_irq_dc_base's; the AXI memory has in addition an exclusive monitor per ID (no failure
// at random). The worst case of each operation is reported; each must be at most 20 cycles. All
// 48 takes must be measured; the program checks both words.
class ib_test_irq_dc_xlat extends ib_test_irq_dc_base;

  function new(ib_tb_vifs vifs);
    super.new("irq_dc_xlat", vifs);
    prog      = "irq_dc_x";
    axi_bytes = 32'h3000;
    axi_excl  = 1'b1;
    case_name = {"amoadd.w, non-cacheable", "lr.w/sc.w, non-cacheable"};
  endfunction

endclass : ib_test_irq_dc_xlat
