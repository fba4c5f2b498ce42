// ib_ic_fetch_if: the fetch side of ib_icache as seen by the I-cache unit testbench: fetch port
// (request, double request and grant, PMP denial, flush, response, idle), speculation and
// PMP state, cache control and status, error injection, the
// I-cache error events (one port per way) and the instruction master's error events (port 0 bus
// error, port 1 + i timeout of ID i). Drivers change signals 1 ps after the rising edge;
// monitors sample at the falling edge.
interface ib_ic_fetch_if (
    input logic clk,   // core clock
    input logic rst_n  // core reset
);
  localparam int unsigned IcDets = ib_pkg::IbErrIcDets;  // I-cache event ports
  localparam int unsigned MDets = ib_pkg::IbErrAxiIDets;  // instruction master event ports

  longint unsigned                        cycle;  // rising edges of clk since time zero
  // Fetch port
  logic                                   req_valid;
  ib_pkg::ib_imem_req_t                   req;
  logic                                   gnt;
  logic                                   flush;
  logic                                   rsp_valid;
  ib_pkg::ib_mem_rsp_t                    rsp;
  logic                                   idle;
  logic                                   req_dbl;  // the following block is asked too (restart)
  logic                                   req_dbl_use;  // and used (fetch pushed its segment)
  logic                                   req_deny;  // PMP: no granule of the block executable
  logic                                   dbl_gnt;  // with gnt: both blocks taken
  ib_pkg::ib_mem_rsp_t                    rsp_hi;  // following block of a double grant
  logic                                   rsp_hi_valid;  // rsp_hi holds it (else the next response)
  // Speculation and PMP state of the core
  logic                                   nonspec;  // no older instruction in flight
  ib_pmp_pkg::ib_pmp_entry_t [      15:0] pmp_entry;  // decoded PMP entries (PmpRegions used)
  // Cache control and status
  ib_pkg::ib_cache_ctl_t                  ctl;
  logic                                   busy;
  // Error injection (tag parity flip on the next allocation)
  logic                                   inject_arm;
  logic                                   inject_done;
  // I-cache error events, one port per way
  logic                      [IcDets-1:0] err_valid;
  ib_pkg::ib_err_event_t     [IcDets-1:0] err;
  // Instruction master error events (port 0 bus error, port 1 + i timeout of ID i); timeout limit
  logic                      [ MDets-1:0] m_err_valid;
  ib_pkg::ib_err_event_t     [ MDets-1:0] m_err;
  logic                      [      31:0] limit;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface : ib_ic_fetch_if
