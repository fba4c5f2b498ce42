// ib_axi_tb_if: AXI4 slave-port signals as driven by the testbench's AXI master (4-bit IDs, data
// up to 64 bits; a 32-bit configuration uses the low half of the data and strobe signals).
interface ib_axi_tb_if (
    input logic clk  // core clock
);
  // Write address
  logic        aw_valid;
  logic [ 3:0] aw_id;
  logic [31:0] aw_addr;
  logic [ 7:0] aw_len;
  logic [ 2:0] aw_size;
  logic [ 1:0] aw_burst;
  logic        aw_lock;
  logic        aw_ready;
  // Write data
  logic        w_valid;
  logic [63:0] w_data;
  logic [ 7:0] w_strb;
  logic        w_last;
  logic        w_ready;
  // Write response
  logic        b_valid;
  logic [ 3:0] b_id;
  logic [ 1:0] b_resp;
  logic        b_ready;
  // Read address
  logic        ar_valid;
  logic [ 3:0] ar_id;
  logic [31:0] ar_addr;
  logic [ 7:0] ar_len;
  logic [ 2:0] ar_size;
  logic [ 1:0] ar_burst;
  logic        ar_lock;
  logic        ar_ready;
  // Read data
  logic        r_valid;
  logic [ 3:0] r_id;
  logic [63:0] r_data;
  logic [ 1:0] r_resp;
  logic        r_last;
  logic        r_ready;
endinterface : ib_axi_tb_if
