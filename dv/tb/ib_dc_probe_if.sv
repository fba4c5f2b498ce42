// ib_dc_probe_if: the error-event ports of the D-cache (source ESRC_DCACHE) and of the AXI4 data
// master (ESRC_AXI_D) inside ib_top, observed by the D-cache tests (paths in ib_tb_paths.svh).
// connected is 0 while ib_top has no D-cache: a test that checks events then fails.
interface ib_dc_probe_if (
    input logic clk,   // core clock
    input logic rst_n  // core reset
);

  logic                                              connected;
  // D-cache events (lookup, write-back copy half 0 and 1), one cycle each
  logic                  [  ib_pkg::IbErrDcDets-1:0] dc_err_valid;
  ib_pkg::ib_err_event_t [  ib_pkg::IbErrDcDets-1:0] dc_err;
  // Data master events (MSHR 0, MSHR 1, uncached path, write-back)
  logic                  [ib_pkg::IbErrAxiDDets-1:0] axi_err_valid;
  ib_pkg::ib_err_event_t [ib_pkg::IbErrAxiDDets-1:0] axi_err;

endinterface : ib_dc_probe_if
