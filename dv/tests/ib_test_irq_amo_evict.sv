// ib_test_irq_amo_evict: an AMO on cacheable AXI memory interrupted while it waits for the
// refill of its line, with a handler whose misses replace the lines of the AMO's set (program
// irq_amo_evict). The AMO's read is the refill of its line (ARLOCK 0); the frame, stimulus and
// checks are ib_test_irq_amo_base's.
class ib_test_irq_amo_evict extends ib_test_irq_amo_base;

  localparam bit [31:0] AmoAddr = DcBase + 32'h3000;

  function new(ib_tb_vifs vifs);
    super.new("irq_amo_evict", vifs);
    prog      = "irq_amo_evict";
    axi_bytes = 32'h3000 + 32'h1_1000;  // the AMO's line and 2 * ways lines one way apart
  endfunction

  function bit is_amo_ar(bit [31:0] addr, bit lock);
    return !lock && ((addr & ~32'h1f) == AmoAddr);
  endfunction

endclass : ib_test_irq_amo_evict
