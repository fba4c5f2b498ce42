// ib_l2_axi_if: the AXI4 master of ib_l2 (8-bit IDs) toward the bench's memory slave, and the
// L2's control, timeout and error-event ports. Data and strobes have the width of the largest
// configuration (64 bits); the top connects the low AxiDataWidth bits.
interface ib_l2_axi_if (
    input logic clk  // core clock
);
  logic            rst_n;  // reset of the L2, driven by the test
  longint unsigned cycle;  // rising edges of clk since time zero

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Write address
  logic [ 7:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awlock;
  logic [ 3:0] awcache;
  logic        awvalid;
  logic        awready;
  // Write data
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  // Write response
  logic [ 7:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  // Read address
  logic [ 7:0] arid;
  logic [31:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arlock;
  logic [ 3:0] arcache;
  logic        arvalid;
  logic        arready;
  // Read data
  logic [ 7:0] rid;
  logic [63:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready;
  // Control port of the L2
  logic        ctl_en;
  logic        ctl_op_valid;
  logic        ctl_op_ready;
  logic [ 1:0] ctl_op;
  logic        ctl_op_all;
  logic [31:0] ctl_op_addr;
  logic        ctl_busy;
  // Error events (one bit per detector, ib_l2_pkg)
  logic [ 7:0] err_valid;
  // Event-counter pulses of the L2 (counted and printed by the test, not checked)
  logic [ 1:0] perf_hit;
  logic [ 1:0] perf_miss;
  logic [ 1:0] perf_back_inval;
  logic [ 1:0] perf_victim_wb;
endinterface : ib_l2_axi_if
