// ib_dc_probe_if: the error-event ports of the D-cache (source ESRC_DCACHE) and of the AXI4 data
// master (ESRC_AXI_D) inside ib_top, observed by the D-cache tests (paths in ib_tb_paths.svh).
// connected is 0 while ib_top has no D-cache: a test that checks events then fails.
interface ib_dc_probe_if (
    input logic clk,   // core clock
    input logic rst_n  // core reset
);

  logic                  connected;
  logic                  dc_err_valid;  // D-cache event, one cycle each
  ib_pkg::ib_err_event_t dc_err;
  logic                  dc_err_lost;
  logic                  axi_err_valid;  // data master event
  ib_pkg::ib_err_event_t axi_err;
  logic                  axi_err_lost;

endinterface : ib_dc_probe_if
