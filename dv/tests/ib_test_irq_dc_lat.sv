// ib_test_irq_dc_lat: interrupt latency behind D-cache sequences (requirement 3), with program
// irq_dc (cases in its header: an AMO on a line not in the D-cache, CBO.FLUSH of a dirty line,
// FENCE.I with 2 and with 16 dirty lines) under the reference-model scoreboard. Memory timing,
// the takes (24 per case, raised 0 .. 23 cycles after each marker) and the latency count are
// ib_test_irq_dc_base's. The worst case of each operation is reported; each must be at most 20
// cycles. All 96 takes must be measured.
class ib_test_irq_dc_lat extends ib_test_irq_dc_base;

  function new(ib_tb_vifs vifs);
    super.new("irq_dc_lat", vifs);
    prog = "irq_dc";
    axi_bytes = 32'h1000;
    case_name = {
      "amoadd.w, line not in the D-cache",
      "cbo.flush of a dirty line",
      "fence.i, 2 dirty lines",
      "fence.i, 16 dirty lines"
    };
  endfunction

endclass : ib_test_irq_dc_lat
