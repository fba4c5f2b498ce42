// ib_periph_if: the 32-bit peripheral port of ib_top. A request is one cycle of req with address,
// write enable, byte enables and write data; the response is one cycle of rvalid with read data
// and error, one or more cycles later; one access is outstanding at a time.
interface ib_periph_if (
    input logic clk,   // core clock
    input logic rst_n  // core reset
);

  longint unsigned cycle;  // rising edges of clk since time zero

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Request (from ib_top)
  logic        req;
  logic        we;
  logic [31:0] addr;
  logic [ 3:0] be;
  logic [31:0] wdata;
  // Response (to ib_top)
  logic        rvalid;
  logic [31:0] rdata;
  logic        err;

endinterface : ib_periph_if
