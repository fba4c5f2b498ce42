// ib_icache_lookup: tag compare, parity check and way select on the RAM outputs of a read.
// Every way's tag entry is parity checked (the valid bit may be the flipped bit); a way matches
// when its entry is clean, valid and holds cmp_tag_i. The 64-bit block blk_i of every way is
// selected and its two words parity checked; the block of the matching way is returned with
// its parity result. Used for fetch lookups, allocation (victim choice) and the probes.
// Combinational, no latency; at most one way matches (asserted by the unit).
module ib_icache_lookup
  import ib_pkg::*;
  import ib_icache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg     = IbCfgDefault,
    localparam int unsigned Ways    = Cfg.IcacheWays,
    localparam int unsigned TagW    = ic_tag_w(Cfg.IcacheBytes, Cfg.IcacheWays),
    localparam int unsigned TagEntW = TagW + 2
) (
    // RAM outputs
    input  logic [  Ways-1:0][   TagEntW-1:0] tag_rdata_i,   // raw tag entries
    input  logic [  Ways-1:0][IcDataEntW-1:0] data_rdata_i,  // raw data entries
    // Compared address
    input  logic [  TagW-1:0]                 cmp_tag_i,     // tag looked for
    input  logic [       1:0]                 blk_i,         // fetch block in the line
    // Results
    output logic [  Ways-1:0]                 tag_perr_o,    // tag entry parity error
    output logic [  Ways-1:0]                 valid_o,       // clean and valid
    output logic [  Ways-1:0]                 match_o,       // clean, valid, tag equal
    output logic                              hit_o,         // some way matches
    output logic [IcWayW-1:0]                 hit_way_o,     // index of the matching way
    output logic [      63:0]                 blk_data_o,    // block of the matching way
    output logic                              data_perr_o    // its parity error
);

  logic [Ways-1:0]       blk_perr;  // per way: a parity error in the selected block
  logic [Ways-1:0][63:0] blk_data;

  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic       tag_odd;
    logic [1:0] word_odd;

    ib_parity #(
        .Width(TagEntW)
    ) u_tag_par (
        .data_i  (tag_rdata_i[w]),
        .parity_o(tag_odd)
    );

    assign blk_data[w] = data_rdata_i[w][64*blk_i+:64];

    for (genvar k = 0; k < 2; k++) begin : g_word
      ib_parity #(
          .Width(33)
      ) u_word_par (
          .data_i  ({data_rdata_i[w][IcLineW+2*blk_i+k], blk_data[w][32*k+:32]}),
          .parity_o(word_odd[k])
      );
    end

    assign tag_perr_o[w] = tag_odd;
    assign valid_o[w]    = !tag_odd && tag_rdata_i[w][TagW];
    assign match_o[w]    = valid_o[w] && (tag_rdata_i[w][TagW-1:0] == cmp_tag_i);
    assign blk_perr[w]   = |word_odd;
  end

  // Way select: AND-OR over the (at most one) matching way.
  always_comb begin
    hit_way_o   = '0;
    blk_data_o  = '0;
    data_perr_o = 1'b0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (match_o[w]) begin
        hit_way_o = hit_way_o | IcWayW'(w);
      end
      blk_data_o  = blk_data_o | (blk_data[w] & {64{match_o[w]}});
      data_perr_o = data_perr_o | (blk_perr[w] && match_o[w]);
    end
  end

  assign hit_o = |match_o;

endmodule : ib_icache_lookup
