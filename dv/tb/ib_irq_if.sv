// ib_irq_if: interrupt inputs and NMI of ib_top. irq holds the largest configuration's 64
// sources; num_src (set by the top) is the number connected.
interface ib_irq_if (
    input logic clk,   // core clock
    input logic rst_n  // core reset
);

  int unsigned            num_src;  // interrupt sources of the configuration
  logic            [63:0] irq;  // source levels
  logic                   nmi;  // non-maskable interrupt request (level)

  longint unsigned        cycle;  // rising edges of clk since time zero

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

endinterface : ib_irq_if
