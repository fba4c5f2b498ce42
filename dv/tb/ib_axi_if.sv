// ib_axi_if: one AXI4 port (five channels) between an agent and ib_top. Data, strobe and ID
// signals have the widths of the largest configuration (64-bit data, 4-bit ID); bus_bytes holds
// the width in bytes of the port actually connected (8 for ftl, 4 for channel), set by the top.
// Unused channels of a read-only port stay idle.
interface ib_axi_if (
    input logic clk,   // core clock
    input logic rst_n  // core reset
);

  int unsigned     bus_bytes;  // data width of the connected port in bytes

  longint unsigned cycle;  // rising edges of clk since time zero

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Write address
  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awlock;
  logic [ 3:0] awcache;
  logic [ 2:0] awprot;
  logic [ 3:0] awqos;
  logic        awvalid;
  logic        awready;
  // Write data
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  // Write response
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  // Read address
  logic [ 3:0] arid;
  logic [31:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arlock;
  logic [ 3:0] arcache;
  logic [ 2:0] arprot;
  logic [ 3:0] arqos;
  logic        arvalid;
  logic        arready;
  // Read data
  logic [ 3:0] rid;
  logic [63:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready;

endinterface : ib_axi_if
