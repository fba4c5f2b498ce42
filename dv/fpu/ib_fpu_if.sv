// ib_fpu_if: the ports of ib_fpu for the unit bench (dv/fpu). The driver writes the inputs after
// the falling edge and samples the outputs one time unit later, before the rising edge that
// takes them.
interface ib_fpu_if (
    input logic clk
);
  import ib_fpu_pkg::*;

  logic        rst_n;
  logic        req_valid;
  logic        req_ready;
  ib_fpu_req_t req;
  logic        rsp_valid;
  logic        rsp_ready;
  ib_fpu_rsp_t rsp;
  logic        commit;
  logic        flush;
  logic        idle;
endinterface : ib_fpu_if
