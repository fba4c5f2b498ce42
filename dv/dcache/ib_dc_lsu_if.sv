// ib_dc_lsu_if: the core-side ports of ib_dside as the D-cache unit bench (tb_dcache) sees them:
// cache control, read port with its deny/live/oldest terms, drain port, sequenced port, evict
// pulses, AXI device port, error events, injection and the data master's timeout inputs.
// Drivers change signals 1 ps after the rising edge; monitors sample at the falling edge.
interface ib_dc_lsu_if (
    input logic clk  // core clock
);
  longint unsigned cycle;  // rising edges of clk since time zero
  logic rst_n;
  // Cache control
  ib_pkg::ib_cache_ctl_t ctl;
  logic dc_busy;
  logic core_idle;
  logic wr_idle;  // no posted store owes its B
  // Read port
  logic rd_valid;
  logic rd_spec;  // speculative valid: high with rd_valid and while a request is held
  ib_pkg::ib_tcm_req_t rd_req;
  logic rd_gnt;
  logic rd_rsp_valid;
  ib_pkg::ib_mem_rsp_t rd_rsp;
  logic rd_deny;
  logic rd_live;
  logic rd_oldest;
  // Drain port
  logic st_valid;
  ib_pkg::ib_tcm_req_t st_req;
  logic st_gnt;
  // Sequenced port
  logic dcs_valid;
  ib_dcache_pkg::dcs_req_t dcs_req;
  logic dcs_gnt;
  logic dcs_done;
  ib_dcache_pkg::dcs_rsp_t dcs_rsp;
  // Lines leaving the cache
  logic evict_valid;
  logic [31:0] evict_addr;
  logic evict_set;  // only the set is known (tag parity error)
  // AXI device port
  logic dev_valid;
  ib_pkg::ib_dev_req_t dev_req;
  logic dev_ready;
  logic dev_rsp_valid;
  ib_pkg::ib_dev_rsp_t dev_rsp;
  // Data master timeout
  logic [31:0] timeout_limit;
  logic timeout_force;
  // Error events, one port per detector: D-cache (lookup, write-back copy half 0 and 1), data
  // master (MSHR 0, MSHR 1, uncached path, write-back)
  logic [ib_pkg::IbErrDcDets-1:0] err_valid;
  ib_pkg::ib_err_event_t [ib_pkg::IbErrDcDets-1:0] err;
  logic [ib_pkg::IbErrAxiDDets-1:0] axi_err_valid;
  ib_pkg::ib_err_event_t [ib_pkg::IbErrAxiDDets-1:0] axi_err;
  logic perf_miss;
  // Error injection
  ib_pkg::ib_inject_t inj;
  logic inj_done;
  logic inj_tag_done;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface : ib_dc_lsu_if
