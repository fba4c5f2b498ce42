// ib_l2_core_if: one core's coherent L1 port of ib_l2 (doc/coherence.rst), between an L1 agent
// of the L2 unit bench and the top. Data and strobes have the width of the largest
// configuration (64-bit data); the top connects the low AxiDataWidth bits.
interface ib_l2_core_if (
    input logic clk  // core clock
);
  // Request (L1 to L2)
  logic        req_valid;
  logic [ 3:0] req_op;
  logic [ 4:0] req_id;
  logic [31:0] req_addr;
  logic [ 7:0] req_len;
  logic [ 2:0] req_size;
  logic        req_wrap;
  logic [ 3:0] req_cache;
  logic        req_user;
  logic        req_ready;
  // Request data (L1 to L2)
  logic        wdat_valid;
  logic [63:0] wdat_data;
  logic [ 7:0] wdat_strb;
  logic        wdat_last;
  logic        wdat_ready;
  // Response (L2 to L1)
  logic        rsp_valid;
  logic        rsp_kind;
  logic [ 4:0] rsp_id;
  logic [63:0] rsp_data;
  logic        rsp_last;
  logic [ 1:0] rsp_resp;
  logic [ 1:0] rsp_grant;
  logic        rsp_ready;
  // Snoop (L2 to L1)
  logic        snp_valid;
  logic        snp_op;
  logic [ 3:0] snp_id;
  logic [31:5] snp_line;
  logic        snp_ready;
  // Snoop response (L1 to L2)
  logic        srsp_valid;
  logic [ 3:0] srsp_id;
  logic        srsp_was_present;
  logic        srsp_data_valid;
  logic [63:0] srsp_data;
  logic        srsp_last;
  logic        srsp_ready;
  // Completion acknowledge (L1 to L2)
  logic        ack_valid;
  logic [ 4:0] ack_id;
  logic        ack_ready;
endinterface : ib_l2_core_if
