// ib_ic_bd_if: backdoor access to the I-cache's tag and data RAM models, for bit flips
// (parity-error tests). Entries as the I-cache chapter of the specification lays them out: tag
// entry [TagW-1:0] tag, [TagW] valid, [TagW+1] even parity over both; data entry (264 bits)
// 32-bit word k at [32k+31:32k], its even parity at [256+k]. The data entry is stored in two
// halves of 132 bits (words 0-3 with their parity bits, words 4-7 with theirs), each in macro
// columns of ColW bits (ftl: 4 x 34, channel: 5 x 28); the tag entry (first of the two copies)
// in one macro (ftl: 256 x 32, bits [20:0]) or flops (channel). Accesses act at once (zero
// time). Paths from ib_tb_paths.svh; the layout constants are checked at elaboration.
`include "ib_tb_paths.svh"

interface ib_ic_bd_if;

  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgDefault;
`ifdef IB_CFG_CHANNEL
  localparam int unsigned Ways = 2;
  localparam int unsigned TagW = 21;
  localparam int unsigned ColW = 28;
`else
  localparam int unsigned Ways = 4;
  localparam int unsigned TagW = 19;
  localparam int unsigned ColW = 34;
`endif
  localparam int unsigned Sets = Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.CacheLineBytes);
  localparam int unsigned EntryW = 264;

  initial begin
    if (Cfg.IcacheWays != Ways || 32 - TagW != $clog2(Sets) + 5) begin
      $fatal(1, "ib_ic_bd_if: %0d ways, %0d sets: update the layout constants", Cfg.IcacheWays,
             Sets);
    end
  end

  function automatic logic [TagW+1:0] read_tag(int unsigned w, int unsigned s);
    logic [TagW+1:0] v;
    v = 'x;
    case (w)
`ifdef IB_CFG_CHANNEL
      0:       v = (TagW + 2)'(`IB_TB_IC_TAG_MEM(0) [s]);
      1:       v = (TagW + 2)'(`IB_TB_IC_TAG_MEM(1) [s]);
`else
      0:       v = (TagW + 2)'(`IB_TB_IC_TAG_MEM(0) [s]);
      1:       v = (TagW + 2)'(`IB_TB_IC_TAG_MEM(1) [s]);
      2:       v = (TagW + 2)'(`IB_TB_IC_TAG_MEM(2) [s]);
      3:       v = (TagW + 2)'(`IB_TB_IC_TAG_MEM(3) [s]);
`endif
      default: $fatal(1, "ib_ic_bd_if: way %0d", w);
    endcase
    return v;
  endfunction

  function automatic void write_tag(int unsigned w, int unsigned s, logic [TagW+1:0] v);
    case (w)
`ifdef IB_CFG_CHANNEL
      0:       `IB_TB_IC_TAG_MEM(0) [s] = v;
      1:       `IB_TB_IC_TAG_MEM(1) [s] = v;
`else
      0:       `IB_TB_IC_TAG_MEM(0) [s] = v;
      1:       `IB_TB_IC_TAG_MEM(1) [s] = v;
      2:       `IB_TB_IC_TAG_MEM(2) [s] = v;
      3:       `IB_TB_IC_TAG_MEM(3) [s] = v;
`endif
      default: $fatal(1, "ib_ic_bd_if: way %0d", w);
    endcase
  endfunction

  // Column c of data half h (0: words 0-3, 1: words 4-7) of way w, set s.
  function automatic logic [63:0] read_col(int unsigned w, int unsigned h, int unsigned c,
                                           int unsigned s);
    logic [63:0] v;
    v = 'x;
    case (w * 32 + h * 16 + c)
`ifdef IB_CFG_CHANNEL
      0:       v = 64'(`IB_TB_IC_DATA_LO_MEM(0, 0) [s]);
      1:       v = 64'(`IB_TB_IC_DATA_LO_MEM(0, 1) [s]);
      2:       v = 64'(`IB_TB_IC_DATA_LO_MEM(0, 2) [s]);
      3:       v = 64'(`IB_TB_IC_DATA_LO_MEM(0, 3) [s]);
      4:       v = 64'(`IB_TB_IC_DATA_LO_MEM(0, 4) [s]);
      16:      v = 64'(`IB_TB_IC_DATA_HI_MEM(0, 0) [s]);
      17:      v = 64'(`IB_TB_IC_DATA_HI_MEM(0, 1) [s]);
      18:      v = 64'(`IB_TB_IC_DATA_HI_MEM(0, 2) [s]);
      19:      v = 64'(`IB_TB_IC_DATA_HI_MEM(0, 3) [s]);
      20:      v = 64'(`IB_TB_IC_DATA_HI_MEM(0, 4) [s]);
      32:      v = 64'(`IB_TB_IC_DATA_LO_MEM(1, 0) [s]);
      33:      v = 64'(`IB_TB_IC_DATA_LO_MEM(1, 1) [s]);
      34:      v = 64'(`IB_TB_IC_DATA_LO_MEM(1, 2) [s]);
      35:      v = 64'(`IB_TB_IC_DATA_LO_MEM(1, 3) [s]);
      36:      v = 64'(`IB_TB_IC_DATA_LO_MEM(1, 4) [s]);
      48:      v = 64'(`IB_TB_IC_DATA_HI_MEM(1, 0) [s]);
      49:      v = 64'(`IB_TB_IC_DATA_HI_MEM(1, 1) [s]);
      50:      v = 64'(`IB_TB_IC_DATA_HI_MEM(1, 2) [s]);
      51:      v = 64'(`IB_TB_IC_DATA_HI_MEM(1, 3) [s]);
      52:      v = 64'(`IB_TB_IC_DATA_HI_MEM(1, 4) [s]);
`else
      0:       v = 64'(`IB_TB_IC_DATA_LO_MEM(0, 0) [s]);
      1:       v = 64'(`IB_TB_IC_DATA_LO_MEM(0, 1) [s]);
      2:       v = 64'(`IB_TB_IC_DATA_LO_MEM(0, 2) [s]);
      3:       v = 64'(`IB_TB_IC_DATA_LO_MEM(0, 3) [s]);
      16:      v = 64'(`IB_TB_IC_DATA_HI_MEM(0, 0) [s]);
      17:      v = 64'(`IB_TB_IC_DATA_HI_MEM(0, 1) [s]);
      18:      v = 64'(`IB_TB_IC_DATA_HI_MEM(0, 2) [s]);
      19:      v = 64'(`IB_TB_IC_DATA_HI_MEM(0, 3) [s]);
      32:      v = 64'(`IB_TB_IC_DATA_LO_MEM(1, 0) [s]);
      33:      v = 64'(`IB_TB_IC_DATA_LO_MEM(1, 1) [s]);
      34:      v = 64'(`IB_TB_IC_DATA_LO_MEM(1, 2) [s]);
      35:      v = 64'(`IB_TB_IC_DATA_LO_MEM(1, 3) [s]);
      48:      v = 64'(`IB_TB_IC_DATA_HI_MEM(1, 0) [s]);
      49:      v = 64'(`IB_TB_IC_DATA_HI_MEM(1, 1) [s]);
      50:      v = 64'(`IB_TB_IC_DATA_HI_MEM(1, 2) [s]);
      51:      v = 64'(`IB_TB_IC_DATA_HI_MEM(1, 3) [s]);
      64:      v = 64'(`IB_TB_IC_DATA_LO_MEM(2, 0) [s]);
      65:      v = 64'(`IB_TB_IC_DATA_LO_MEM(2, 1) [s]);
      66:      v = 64'(`IB_TB_IC_DATA_LO_MEM(2, 2) [s]);
      67:      v = 64'(`IB_TB_IC_DATA_LO_MEM(2, 3) [s]);
      80:      v = 64'(`IB_TB_IC_DATA_HI_MEM(2, 0) [s]);
      81:      v = 64'(`IB_TB_IC_DATA_HI_MEM(2, 1) [s]);
      82:      v = 64'(`IB_TB_IC_DATA_HI_MEM(2, 2) [s]);
      83:      v = 64'(`IB_TB_IC_DATA_HI_MEM(2, 3) [s]);
      96:      v = 64'(`IB_TB_IC_DATA_LO_MEM(3, 0) [s]);
      97:      v = 64'(`IB_TB_IC_DATA_LO_MEM(3, 1) [s]);
      98:      v = 64'(`IB_TB_IC_DATA_LO_MEM(3, 2) [s]);
      99:      v = 64'(`IB_TB_IC_DATA_LO_MEM(3, 3) [s]);
      112:     v = 64'(`IB_TB_IC_DATA_HI_MEM(3, 0) [s]);
      113:     v = 64'(`IB_TB_IC_DATA_HI_MEM(3, 1) [s]);
      114:     v = 64'(`IB_TB_IC_DATA_HI_MEM(3, 2) [s]);
      115:     v = 64'(`IB_TB_IC_DATA_HI_MEM(3, 3) [s]);
`endif
      default: $fatal(1, "ib_ic_bd_if: way %0d half %0d column %0d", w, h, c);
    endcase
    return v;
  endfunction

  function automatic void write_col(int unsigned w, int unsigned h, int unsigned c, int unsigned s,
                                    logic [63:0] v);
    case (w * 32 + h * 16 + c)
`ifdef IB_CFG_CHANNEL
      0:       `IB_TB_IC_DATA_LO_MEM(0, 0) [s] = ColW'(v);
      1:       `IB_TB_IC_DATA_LO_MEM(0, 1) [s] = ColW'(v);
      2:       `IB_TB_IC_DATA_LO_MEM(0, 2) [s] = ColW'(v);
      3:       `IB_TB_IC_DATA_LO_MEM(0, 3) [s] = ColW'(v);
      4:       `IB_TB_IC_DATA_LO_MEM(0, 4) [s] = ColW'(v);
      16:      `IB_TB_IC_DATA_HI_MEM(0, 0) [s] = ColW'(v);
      17:      `IB_TB_IC_DATA_HI_MEM(0, 1) [s] = ColW'(v);
      18:      `IB_TB_IC_DATA_HI_MEM(0, 2) [s] = ColW'(v);
      19:      `IB_TB_IC_DATA_HI_MEM(0, 3) [s] = ColW'(v);
      20:      `IB_TB_IC_DATA_HI_MEM(0, 4) [s] = ColW'(v);
      32:      `IB_TB_IC_DATA_LO_MEM(1, 0) [s] = ColW'(v);
      33:      `IB_TB_IC_DATA_LO_MEM(1, 1) [s] = ColW'(v);
      34:      `IB_TB_IC_DATA_LO_MEM(1, 2) [s] = ColW'(v);
      35:      `IB_TB_IC_DATA_LO_MEM(1, 3) [s] = ColW'(v);
      36:      `IB_TB_IC_DATA_LO_MEM(1, 4) [s] = ColW'(v);
      48:      `IB_TB_IC_DATA_HI_MEM(1, 0) [s] = ColW'(v);
      49:      `IB_TB_IC_DATA_HI_MEM(1, 1) [s] = ColW'(v);
      50:      `IB_TB_IC_DATA_HI_MEM(1, 2) [s] = ColW'(v);
      51:      `IB_TB_IC_DATA_HI_MEM(1, 3) [s] = ColW'(v);
      52:      `IB_TB_IC_DATA_HI_MEM(1, 4) [s] = ColW'(v);
`else
      0:       `IB_TB_IC_DATA_LO_MEM(0, 0) [s] = ColW'(v);
      1:       `IB_TB_IC_DATA_LO_MEM(0, 1) [s] = ColW'(v);
      2:       `IB_TB_IC_DATA_LO_MEM(0, 2) [s] = ColW'(v);
      3:       `IB_TB_IC_DATA_LO_MEM(0, 3) [s] = ColW'(v);
      16:      `IB_TB_IC_DATA_HI_MEM(0, 0) [s] = ColW'(v);
      17:      `IB_TB_IC_DATA_HI_MEM(0, 1) [s] = ColW'(v);
      18:      `IB_TB_IC_DATA_HI_MEM(0, 2) [s] = ColW'(v);
      19:      `IB_TB_IC_DATA_HI_MEM(0, 3) [s] = ColW'(v);
      32:      `IB_TB_IC_DATA_LO_MEM(1, 0) [s] = ColW'(v);
      33:      `IB_TB_IC_DATA_LO_MEM(1, 1) [s] = ColW'(v);
      34:      `IB_TB_IC_DATA_LO_MEM(1, 2) [s] = ColW'(v);
      35:      `IB_TB_IC_DATA_LO_MEM(1, 3) [s] = ColW'(v);
      48:      `IB_TB_IC_DATA_HI_MEM(1, 0) [s] = ColW'(v);
      49:      `IB_TB_IC_DATA_HI_MEM(1, 1) [s] = ColW'(v);
      50:      `IB_TB_IC_DATA_HI_MEM(1, 2) [s] = ColW'(v);
      51:      `IB_TB_IC_DATA_HI_MEM(1, 3) [s] = ColW'(v);
      64:      `IB_TB_IC_DATA_LO_MEM(2, 0) [s] = ColW'(v);
      65:      `IB_TB_IC_DATA_LO_MEM(2, 1) [s] = ColW'(v);
      66:      `IB_TB_IC_DATA_LO_MEM(2, 2) [s] = ColW'(v);
      67:      `IB_TB_IC_DATA_LO_MEM(2, 3) [s] = ColW'(v);
      80:      `IB_TB_IC_DATA_HI_MEM(2, 0) [s] = ColW'(v);
      81:      `IB_TB_IC_DATA_HI_MEM(2, 1) [s] = ColW'(v);
      82:      `IB_TB_IC_DATA_HI_MEM(2, 2) [s] = ColW'(v);
      83:      `IB_TB_IC_DATA_HI_MEM(2, 3) [s] = ColW'(v);
      96:      `IB_TB_IC_DATA_LO_MEM(3, 0) [s] = ColW'(v);
      97:      `IB_TB_IC_DATA_LO_MEM(3, 1) [s] = ColW'(v);
      98:      `IB_TB_IC_DATA_LO_MEM(3, 2) [s] = ColW'(v);
      99:      `IB_TB_IC_DATA_LO_MEM(3, 3) [s] = ColW'(v);
      112:     `IB_TB_IC_DATA_HI_MEM(3, 0) [s] = ColW'(v);
      113:     `IB_TB_IC_DATA_HI_MEM(3, 1) [s] = ColW'(v);
      114:     `IB_TB_IC_DATA_HI_MEM(3, 2) [s] = ColW'(v);
      115:     `IB_TB_IC_DATA_HI_MEM(3, 3) [s] = ColW'(v);
`endif
      default: $fatal(1, "ib_ic_bd_if: way %0d half %0d column %0d", w, h, c);
    endcase
  endfunction

  // Inverts bit b of the tag entry of way w, set s.
  function automatic void flip_tag(int unsigned w, int unsigned s, int unsigned b);
    logic [TagW+1:0] v = read_tag(w, s);
    v[b] = ~v[b];
    write_tag(w, s, v);
  endfunction

  // Inverts bit b (0 .. 263) of the data entry of way w, set s: word k < 4 and its parity bit
  // are in the lower half (words at [127:0], parity at [128 + k]), words 4-7 and theirs in the
  // upper half.
  function automatic void flip_data(int unsigned w, int unsigned s, int unsigned b);
    int unsigned        h;
    int unsigned        hb;
    logic        [63:0] v;
    if (b < 256) begin
      h  = b / 128;
      hb = b % 128;
    end else begin
      h  = (b - 256) / 4;
      hb = 128 + (b - 256) % 4;
    end
    v          = read_col(w, h, hb / ColW, s);
    v[hb%ColW] = ~v[hb%ColW];
    write_col(w, h, hb / ColW, s, v);
  endfunction

  // Way whose valid tag entry of set s holds tag t, or -1.
  function automatic int find_way(int unsigned s, logic [TagW-1:0] t);
    for (int unsigned w = 0; w < Ways; w++) begin
      logic [TagW+1:0] e = read_tag(w, s);
      if (e[TagW] === 1'b1 && e[TagW-1:0] === t) return w;
    end
    return -1;
  endfunction

endinterface : ib_ic_bd_if
