// ib_test_irq_amo_nc: an AMO on non-cacheable AXI memory (a memory attribute region) interrupted
// while its exclusive read is outstanding, with a handler that uses the uncached path (an
// uncached load and a posted uncached store of other words of the region; program irq_amo_nc).
// The AMO's read is its exclusive read (ARLOCK 1 at its word); the AXI memory has an exclusive
// monitor per ID (no failure at random). Frame, stimulus and checks: ib_test_irq_amo_base's.
class ib_test_irq_amo_nc extends ib_test_irq_amo_base;

  localparam bit [31:0] AmoAddr = DcBase + 32'h2000;

  function new(ib_tb_vifs vifs);
    super.new("irq_amo_nc", vifs);
    prog      = "irq_amo_nc";
    axi_bytes = 32'h3000;
    axi_excl  = 1'b1;
  endfunction

  function bit is_amo_ar(bit [31:0] addr, bit lock);
    return lock && (addr == AmoAddr);
  endfunction

endclass : ib_test_irq_amo_nc
