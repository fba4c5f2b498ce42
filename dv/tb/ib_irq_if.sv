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

  // Observed (assigned by the top): the core-local register block's one-cycle access from the
  // device bridge and its answer, for the interrupt-controller model.
  logic                   local_valid;
  logic            [31:0] local_addr;
  logic                   local_we;
  logic            [ 3:0] local_be;
  logic            [31:0] local_wdata;
  logic                   local_user;
  logic            [31:0] local_rdata;
  logic                   local_err;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

endinterface : ib_irq_if
