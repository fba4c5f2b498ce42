// ib_tcm_port_if: one requester port of ib_tcm_ctrl (core A, core B, drain, AXI slave, scrubber)
// as seen by the TCM testbench: request (valid/gnt), read response and, for the AXI slave port,
// the write-merge error flag. Drivers change signals 1 ps after the rising edge; monitors sample
// at the falling edge.
interface ib_tcm_port_if (
    input logic clk  // core clock
);
  logic                valid;  // request
  ib_pkg::ib_tcm_req_t req;  // request payload
  logic                gnt;  // granted in this cycle
  logic                rsp_valid;  // read response
  ib_pkg::ib_mem_rsp_t rsp;  // read response payload
  logic                wr_err;  // AXI port only: a partial half was not merged
endinterface : ib_tcm_port_if
