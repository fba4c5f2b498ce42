// ib_ic_fill_if: the fill interface between ib_icache and ib_axi_imaster, observed (never
// driven) by the I-cache unit testbench for the fill-buffer state coverage and the rule that an
// uncached transfer is issued only for the live, unflushed request in the lookup stage.
interface ib_ic_fill_if (
    input logic clk  // core clock
);
  logic                                fill_valid;
  ib_icache_pkg::ic_fill_req_t         fill_req;
  logic                                fill_ready;
  logic                                beat_valid;
  ib_icache_pkg::ic_fill_beat_t        beat;
  logic                         [15:0] expire;
  logic                         [15:0] quarantine;
endinterface : ib_ic_fill_if
