// ib_dc_coh_if: the coherent memory-side ports of the D-cache (doc/coherence.rst) as the
// coherent D-cache bench (tb_dcache_coh) sees them: request, request data, response, snoop,
// snoop response and completion acknowledge, each valid/ready. Data and IDs have the widths of
// the largest configuration (64-bit data, 8-bit IDs); the top maps the unit's payload structs
// onto these signals. Drivers change signals 1 ps after the rising edge; monitors sample at the
// falling edge.
interface ib_dc_coh_if (
    input logic clk  // core clock
);
  longint unsigned                  cycle;  // rising edges of clk since time zero
  // Request (L1 to L2)
  logic                             req_valid;
  logic                             req_ready;
  ib_coh_pkg::coh_req_op_e          req_op;
  logic                      [ 7:0] req_id;
  logic                      [31:0] req_addr;
  logic                      [ 7:0] req_len;
  logic                      [ 2:0] req_size;
  logic                             req_wrap;
  logic                      [ 3:0] req_cache;
  logic                             req_user;
  // Request data (L1 to L2)
  logic                             wd_valid;
  logic                             wd_ready;
  logic                      [63:0] wd_data;
  logic                      [ 7:0] wd_strb;
  logic                             wd_last;
  // Response (L2 to L1)
  logic                             rsp_valid;
  logic                             rsp_ready;
  ib_coh_pkg::coh_rsp_kind_e        rsp_kind;
  logic                      [ 7:0] rsp_id;
  logic                      [63:0] rsp_data;
  logic                             rsp_last;
  ib_coh_pkg::coh_resp_e            rsp_resp;
  ib_coh_pkg::coh_grant_e           rsp_grant;
  logic                             rsp_timeout;  // an error answer is a progress timeout
  // Snoop (L2 to L1)
  logic                             snp_valid;
  logic                             snp_ready;
  ib_coh_pkg::coh_snp_op_e          snp_op;
  logic                      [ 7:0] snp_id;
  logic                      [31:5] snp_line;
  // Snoop response (L1 to L2)
  logic                             sr_valid;
  logic                             sr_ready;
  logic                      [ 7:0] sr_id;
  logic                             sr_present;
  logic                             sr_data_valid;
  logic                      [63:0] sr_data;
  logic                             sr_last;
  // Completion acknowledge (L1 to L2)
  logic                             ack_valid;
  logic                             ack_ready;
  logic                      [ 7:0] ack_id;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface : ib_dc_coh_if
