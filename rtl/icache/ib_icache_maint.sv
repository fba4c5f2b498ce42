// ib_icache_maint: maintenance engine of the I-cache.
// Tag walk: after reset and on every invalidate-all pulse, one set per cycle from set 0 is
// written invalid in every way (walk_o with walk_index_o; the walk always has the RAM port).
// A pulse during a walk restarts it.
// Line invalidate: on inval_line_i the line holding inval_addr_i is looked up with a tag read of
// its set (linv_probe_req_o until linv_probe_gnt_i), the ways matching in the next cycle
// (linv_check_o, linv_match_i) are written invalid (linv_wr_req_o until linv_wr_gnt_i). It is
// dropped by an invalidate-all or a walk. busy_o: a walk or a line invalidate is in progress.
// All outputs come from registers.
module ib_icache_maint
  import ib_pkg::*;
  import ib_icache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned Ways   = Cfg.IcacheWays,
    localparam int unsigned Sets   = ic_sets(Cfg.IcacheBytes, Cfg.IcacheWays),
    localparam int unsigned IndexW = ic_index_w(Cfg.IcacheBytes, Cfg.IcacheWays),
    localparam int unsigned TagW   = ic_tag_w(Cfg.IcacheBytes, Cfg.IcacheWays)
) (
    // Clock and reset
    input  logic              clk_i,             // clock
    input  logic              rst_ni,            // asynchronous reset, active low
    // Operation pulses (cache control)
    input  logic              inval_all_i,       // invalidate every line
    input  logic              inval_line_i,      // invalidate the line of inval_addr_i
    input  logic [      31:0] inval_addr_i,      // address of the line
    // Tag walk
    output logic              walk_o,            // write every way of walk_index_o invalid
    output logic [IndexW-1:0] walk_index_o,      // set walked in this cycle
    // Line invalidate
    output logic              linv_probe_req_o,  // tag read of linv_index_o wanted
    input  logic              linv_probe_gnt_i,  // the read is made in this cycle
    output logic              linv_check_o,      // the probe's tags are on the RAM outputs
    output logic [  TagW-1:0] linv_tag_o,        // tag compared
    output logic [IndexW-1:0] linv_index_o,      // set probed and written
    input  logic [  Ways-1:0] linv_match_i,      // ways holding the line (in linv_check_o)
    output logic              linv_wr_req_o,     // write the ways linv_ways_o invalid
    output logic [  Ways-1:0] linv_ways_o,       // ways written
    input  logic              linv_wr_gnt_i,     // the write is made in this cycle
    // Status
    output logic              busy_o             // walk or line invalidate in progress
);

  localparam logic [IndexW-1:0] LastSet = IndexW'(Sets - 1);

  typedef enum logic [1:0] {
    LINV_IDLE  = 2'd0,
    LINV_PROBE = 2'd1,  // waiting for the tag read
    LINV_CHECK = 2'd2,  // compare the tags read in the previous cycle
    LINV_WRITE = 2'd3   // waiting for the invalidation write
  } linv_state_e;

  logic                     walk_q;
  logic        [IndexW-1:0] walk_idx_q;
  linv_state_e              linv_q;
  linv_state_e              linv_d;
  logic        [      31:0] linv_addr_q;
  logic        [  Ways-1:0] linv_ways_q;

  // ---------------------------------------------------------------------------------------------
  // Tag walk: starts at reset, restarts on every invalidate-all pulse
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q     <= 1'b1;
      walk_idx_q <= '0;
    end else if (inval_all_i) begin
      walk_q     <= 1'b1;
      walk_idx_q <= '0;
    end else if (walk_q) begin
      walk_q     <= (walk_idx_q != LastSet);
      walk_idx_q <= walk_idx_q + IndexW'(1);
    end
  end

  assign walk_o       = walk_q;
  assign walk_index_o = walk_idx_q;

  // ---------------------------------------------------------------------------------------------
  // Line invalidate
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    linv_d = linv_q;
    unique case (linv_q)
      LINV_IDLE:  if (inval_line_i && !walk_q) linv_d = LINV_PROBE;
      LINV_PROBE: if (linv_probe_gnt_i) linv_d = LINV_CHECK;
      LINV_CHECK: linv_d = (linv_match_i != '0) ? LINV_WRITE : LINV_IDLE;
      LINV_WRITE: if (linv_wr_gnt_i) linv_d = LINV_IDLE;
      default:    linv_d = LINV_IDLE;
    endcase
    if (inval_all_i || walk_q) begin
      linv_d = LINV_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linv_q <= LINV_IDLE;
    end else begin
      linv_q <= linv_d;
    end
  end

  // Datapath: address at the pulse, matching ways at the check.
  always_ff @(posedge clk_i) begin
    if (inval_line_i && (linv_q == LINV_IDLE)) begin
      linv_addr_q <= inval_addr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (linv_q == LINV_CHECK) begin
      linv_ways_q <= linv_match_i;
    end
  end

  assign linv_probe_req_o = (linv_q == LINV_PROBE) && !walk_q;
  assign linv_check_o     = (linv_q == LINV_CHECK);
  assign linv_wr_req_o    = (linv_q == LINV_WRITE);
  assign linv_ways_o      = linv_ways_q;
  assign linv_tag_o       = linv_addr_q[31-:TagW];
  assign linv_index_o     = linv_addr_q[$clog2(IcLineBytes)+:IndexW];
  assign busy_o           = walk_q || (linv_q != LINV_IDLE);

  logic unused_addr;
  assign unused_addr = ^linv_addr_q[$clog2(IcLineBytes)-1:0];

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // A line invalidate commits a CSR write that refetches behind it; the next one cannot commit
  // before this one has finished.
  a_linv_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_line_i |-> (linv_q == LINV_IDLE))
  else $error("ib_icache_maint: line invalidate while one is in progress");
  a_walk_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_q |-> 32'(walk_idx_q) < Sets)
  else $error("ib_icache_maint: walk index beyond the sets");
  a_probe_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) linv_probe_gnt_i |-> linv_probe_req_o)
  else $error("ib_icache_maint: probe granted without a request");
  a_wr_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) linv_wr_gnt_i |-> linv_wr_req_o)
  else $error("ib_icache_maint: write granted without a request");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {inval_all_i, inval_line_i, linv_probe_gnt_i, linv_wr_gnt_i}
  ))
  else $error("ib_icache_maint: control unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_icache_maint
