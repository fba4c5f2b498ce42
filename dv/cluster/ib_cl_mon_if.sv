// ib_cl_mon_if: the cluster bench's view of each core's D-side coherent channels and of its
// D-side L1's miss and read answers, for the measurement monitor (ib_cl_perf_mon) and the bus
// error checker (ib_cl_err_chk). Observation points only (paths in ib_cl_paths.svh): the L1's
// request (valid, ready, operation, ID, address), its response beats (kind, ID, last, status),
// the L2's snoops to the core and the core's snoop answers, the MSHR allocation pulse of the
// D-side L1 (a miss) and its read answers to the core, the answer of the abstract-command engine.
interface ib_cl_mon_if (
    input logic clk  // core clock
);
  // D-side L1 request of core c (the coherent interface, before the join with the I-side)
  logic [1:0]       req_valid;
  logic [1:0]       req_ready;
  logic [1:0][ 3:0] req_op;  // ib_coh_pkg::coh_req_op_e
  logic [1:0][ 3:0] req_id;
  logic [1:0][31:0] req_addr;
  // D-side L1 response of core c (never back-pressured)
  logic [1:0]       rsp_valid;
  logic [1:0]       rsp_kind;  // ib_coh_pkg::coh_rsp_kind_e
  logic [1:0][ 3:0] rsp_id;
  logic [1:0]       rsp_last;
  logic [1:0][ 1:0] rsp_resp;  // ib_coh_pkg::coh_resp_e
  logic [1:0][ 1:0] rsp_grant;  // ib_coh_pkg::coh_grant_e
  // Snoops of the L2 to core c (line address) and core c's snoop answers
  logic [1:0]       snp_valid;
  logic [1:0]       snp_ready;
  logic [1:0][26:0] snp_line;
  logic [1:0]       srsp_valid;
  logic [1:0]       srsp_ready;
  logic [1:0]       srsp_data;  // the answer carries the line's data (it was dirty)
  // D-side L1 of core c: a miss allocated an MSHR; a read (load, LR) is answered to the core
  logic [1:0]       miss;
  logic [1:0]       rd_answer;
  // Core c's abstract-command engine answers (the one-cycle done of the debug chapter)
  logic [1:0]       abs_done;
endinterface : ib_cl_mon_if
