// ib_apb_if: the APB4 debug port of ib_top, in the debug clock domain.
interface ib_apb_if (
    input logic pclk,    // debug clock
    input logic presetn  // debug reset
);

  logic        psel;
  logic        penable;
  logic [11:0] paddr;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

endinterface : ib_apb_if
