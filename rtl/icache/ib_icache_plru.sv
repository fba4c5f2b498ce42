// ib_icache_plru: tree pseudo-LRU bits of the I-cache, Ways - 1 flops per set (2 or 4 ways).
// Four ways: bit 0 points to the pair holding the victim (1: ways 2 and 3), bit 1 to the victim
// way of pair 0 (1: way 1), bit 2 to that of pair 1 (1: way 3); an access points every bit on
// its path away from the accessed way. Two ways: one bit, the victim way.
// victim_o is combinational from the bits of vic_index_i. A clear (the tag walk) or an update
// (an access: hit or allocation) writes the bits of one set at the clock edge; clear wins.
// The bits are a replacement hint: they are not reset, the walk after reset clears them.
module ib_icache_plru
  import ib_pkg::*;
  import ib_icache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned Ways   = Cfg.IcacheWays,
    localparam int unsigned Sets   = ic_sets(Cfg.IcacheBytes, Cfg.IcacheWays),
    localparam int unsigned IndexW = ic_index_w(Cfg.IcacheBytes, Cfg.IcacheWays),
    localparam int unsigned BitsW  = Ways - 1
) (
    // Clock
    input  logic              clk_i,        // clock
    // Victim of one set
    input  logic [IndexW-1:0] vic_index_i,  // set
    output logic [IcWayW-1:0] victim_o,     // its pseudo-LRU way
    // Update on an access
    input  logic              upd_valid_i,  // a way of the set was accessed
    input  logic [IndexW-1:0] upd_index_i,  // set
    input  logic [IcWayW-1:0] upd_way_i,    // accessed way
    // Clear (tag walk)
    input  logic              clr_valid_i,  // clear the bits of the set
    input  logic [IndexW-1:0] clr_index_i   // set
);

  if (Ways != 2 && Ways != 4) begin : g_ways_err
    $error("ib_icache_plru: IcacheWays must be 2 or 4");
  end

  logic [BitsW-1:0] bits_q   [Sets];
  logic [BitsW-1:0] vic_bits;
  logic [BitsW-1:0] upd_bits;
  logic [BitsW-1:0] upd_old;

  assign vic_bits = bits_q[vic_index_i];
  assign upd_old  = bits_q[upd_index_i];

  if (Ways == 4) begin : g_four
    always_comb begin
      victim_o    = vic_bits[0] ? (vic_bits[2] ? 2'd3 : 2'd2) : (vic_bits[1] ? 2'd1 : 2'd0);
      upd_bits    = upd_old;
      upd_bits[0] = !upd_way_i[1];
      if (upd_way_i[1]) begin
        upd_bits[2] = !upd_way_i[0];
      end else begin
        upd_bits[1] = !upd_way_i[0];
      end
    end
  end else begin : g_two
    always_comb begin
      victim_o    = {1'b0, vic_bits[0]};
      upd_bits    = upd_old;
      upd_bits[0] = !upd_way_i[0];
    end
    logic unused_upd_way;
    assign unused_upd_way = upd_way_i[1];
  end

  // Datapath: one set written per cycle.
  always_ff @(posedge clk_i) begin
    if (clr_valid_i) begin
      bits_q[clr_index_i] <= '0;
    end else if (upd_valid_i) begin
      bits_q[upd_index_i] <= upd_bits;
    end
  end

`ifndef SYNTHESIS
  a_way_range :
  assert property (@(posedge clk_i) upd_valid_i |-> 32'(upd_way_i) < Ways)
  else $error("ib_icache_plru: update of way %0d beyond the ways", upd_way_i);
  a_ctrl_known :
  assert property (@(posedge clk_i) !$isunknown({upd_valid_i, clr_valid_i}))
  else $error("ib_icache_plru: control unknown");
`endif

endmodule : ib_icache_plru
