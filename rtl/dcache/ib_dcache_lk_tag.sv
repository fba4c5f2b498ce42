// ib_dcache_lk_tag: tag compare and way select of the lookup's stage L1 (combinational): per
//   way the tag compare with its parity and the SECDED decode of the addressed 32-bit word (in
//   parallel with the compare), then the hit way, the first way with a parity error and the
//   hit way's decoded word, error flags and dirty bit.
// Function: a way hits when valid, its tag matches and its parity is good; hit_o and perr_o
//   count only while the cache is enabled (way_hit_o and way_perr_o always).
// Latency: combinational (part of ib_dcache_lookup's stage L1).
// Handshakes: none.
module ib_dcache_lk_tag
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg   = IbCfgDefault,
    localparam int unsigned Ways  = Cfg.DcacheWays,
    localparam int unsigned WayW  = (Cfg.DcacheWays > 2) ? 2 : 1,
    localparam int unsigned TagW  = dc_tag_w(Cfg),
    localparam int unsigned TagEW = TagW + 1
) (
    // The looked-up address: its tag and the 32-bit half of the row
    input  logic                                    dc_en_i,
    input  logic [TagW-1:0]                         tag_cmp_i,
    input  logic                                    half_i,
    // Arrays
    input  logic [Ways-1:0][TagEW-1:0]              tag_i,
    input  logic [Ways-1:0][      1:0][DcCodeW-1:0] data_i,
    input  logic [Ways-1:0]                         valid_i,
    input  logic [Ways-1:0]                         dirty_i,
    // Per way and selected
    output logic [Ways-1:0]                         way_hit_o,
    output logic [Ways-1:0]                         way_perr_o,
    output logic                                    hit_o,
    output logic [     1:0]                         hit_way_o,
    output logic                                    perr_o,
    output logic [     1:0]                         par_way_o,     // first way with a parity error
    output logic [    31:0]                         hit_word_o,    // decoded word of the hit way
    output logic                                    hit_single_o,
    output logic                                    hit_double_o,
    output logic [     6:0]                         hit_synd_o,
    output logic                                    hit_dirty_o
);

  logic [Ways-1:0]       way_match;
  logic [Ways-1:0][31:0] dec_data;
  logic [Ways-1:0][ 6:0] dec_synd;
  logic [Ways-1:0]       dec_single;
  logic [Ways-1:0]       dec_double;

  for (genvar w = 0; w < Ways; w++) begin : g_way
    assign way_match[w]  = (tag_i[w][TagW-1:0] == tag_cmp_i);
    assign way_perr_o[w] = valid_i[w] && (^tag_i[w]);
    assign way_hit_o[w]  = valid_i[w] && way_match[w] && !(^tag_i[w]);

    // Decode in parallel with the compare: the way select picks a decoded word.
    ib_secded_dec u_dec (
        .code_i      (data_i[w][half_i]),
        .data_o      (dec_data[w]),
        .syndrome_o  (dec_synd[w]),
        .single_err_o(dec_single[w]),
        .double_err_o(dec_double[w])
    );
  end

  always_comb begin
    hit_way_o = '0;
    par_way_o = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (way_hit_o[w]) hit_way_o = 2'(w);
      if (way_perr_o[w]) par_way_o = 2'(w);
    end
  end

  assign hit_o        = (way_hit_o != '0) && dc_en_i;
  assign perr_o       = (way_perr_o != '0) && dc_en_i;
  assign hit_word_o   = dec_data[hit_way_o];
  assign hit_single_o = dec_single[hit_way_o[WayW-1:0]];
  assign hit_double_o = dec_double[hit_way_o[WayW-1:0]];
  assign hit_synd_o   = dec_synd[hit_way_o];
  assign hit_dirty_o  = dirty_i[hit_way_o[WayW-1:0]];

endmodule : ib_dcache_lk_tag
