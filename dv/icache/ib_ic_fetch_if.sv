// ib_ic_fetch_if: the fetch side of ib_icache as seen by the I-cache unit testbench: fetch port
// (request, grant, flush, response, idle), cache control and status, error injection, the
// I-cache error event and the instruction master's error event. Drivers change signals 1 ps
// after the rising edge; monitors sample at the falling edge.
interface ib_ic_fetch_if (
    input logic clk,   // core clock
    input logic rst_n  // core reset
);
  longint unsigned              cycle;  // rising edges of clk since time zero
  // Fetch port
  logic                         req_valid;
  ib_pkg::ib_imem_req_t         req;
  logic                         gnt;
  logic                         flush;
  logic                         rsp_valid;
  ib_pkg::ib_mem_rsp_t          rsp;
  logic                         idle;
  // Cache control and status
  ib_pkg::ib_cache_ctl_t        ctl;
  logic                         busy;
  // Error injection (tag parity flip on the next allocation)
  logic                         inject_arm;
  logic                         inject_done;
  // I-cache error event
  logic                         err_valid;
  ib_pkg::ib_err_event_t        err;
  logic                         err_lost;
  // Instruction master error event and timeout limit
  logic                         m_err_valid;
  ib_pkg::ib_err_event_t        m_err;
  logic                         m_err_lost;
  logic                  [31:0] limit;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface : ib_ic_fetch_if
