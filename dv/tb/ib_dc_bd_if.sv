// ib_dc_bd_if: backdoor access to the D-cache RAM models for error injection (paths from
// ib_tb_paths.svh, layout from the D-cache specification): data words of 39 bits (SECDED code
// word {check, data}) by way, half and word index set * 4 + row; tag entries (tag and parity)
// by way and set. find_way() looks up the way whose tag entry holds an address's tag. Accesses
// act at once (zero time) and are meant for a cache that no request uses at that moment.
`include "ib_tb_paths.svh"

interface ib_dc_bd_if;

  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgDefault;
  localparam int unsigned Ways = Cfg.DcacheWays;
  localparam int unsigned Sets = Cfg.DcacheBytes / (32 * Ways);
  localparam int unsigned IndexW = $clog2(Sets);
  localparam int unsigned TagW = 32 - 5 - IndexW;
  localparam int unsigned DataDepth = Sets * 4;
  localparam int unsigned DataSel = ib_tech_pkg::ib_sp_select(DataDepth, 39);
  localparam int unsigned TagSel = ib_tech_pkg::ib_sp_select(Sets, TagW + 1);
  localparam int unsigned DataMacroDepth = ib_tech_pkg::SpMacros[DataSel].depth;
  localparam int unsigned DataRows = ib_tech_pkg::ib_ceil_div(DataDepth, DataMacroDepth);
`ifdef IB_CFG_CHANNEL
  localparam int unsigned ListedRows = 1;
`else
  localparam int unsigned ListedRows = 4;
`endif

  initial begin
    if (!ib_tech_pkg::ib_use_macro(
            DataDepth, 39
        ) || DataRows != ListedRows || ib_tech_pkg::SpMacros[DataSel].width < 39) begin
      $fatal(1,
             "ib_dc_bd_if: D-cache data RAMs map to %0d rows of %0d x %0d macros; update the list",
             DataRows, DataMacroDepth, ib_tech_pkg::SpMacros[DataSel].width);
    end
`ifdef IB_CFG_CHANNEL
    if (ib_tech_pkg::ib_use_macro(Sets, TagW + 1)) begin
      $fatal(1, "ib_dc_bd_if: the channel tag RAM is a macro; update the paths");
    end
`else
    if (!ib_tech_pkg::ib_use_macro(
            Sets, TagW + 1
        ) || ib_tech_pkg::SpMacros[TagSel].depth < Sets ||
            ib_tech_pkg::SpMacros[TagSel].width < TagW + 1) begin
      $fatal(1, "ib_dc_bd_if: the ftl tag RAM is not one macro; update the paths");
    end
`endif
  end

  // Case selector: row * 8 + way * 2 + half.
  function automatic logic [38:0] read_data(int unsigned w, int unsigned h, int unsigned idx);
    int unsigned a = idx % DataMacroDepth;
    case ((idx / DataMacroDepth) * 8 + w * 2 + h)
      0:       return 39'(`IB_TB_DC_DATA_MEM(0, 0, 0) [a]);
      1:       return 39'(`IB_TB_DC_DATA_MEM(0, 1, 0) [a]);
      2:       return 39'(`IB_TB_DC_DATA_MEM(1, 0, 0) [a]);
      3:       return 39'(`IB_TB_DC_DATA_MEM(1, 1, 0) [a]);
`ifndef IB_CFG_CHANNEL
      4:       return 39'(`IB_TB_DC_DATA_MEM(2, 0, 0) [a]);
      5:       return 39'(`IB_TB_DC_DATA_MEM(2, 1, 0) [a]);
      6:       return 39'(`IB_TB_DC_DATA_MEM(3, 0, 0) [a]);
      7:       return 39'(`IB_TB_DC_DATA_MEM(3, 1, 0) [a]);
      8:       return 39'(`IB_TB_DC_DATA_MEM(0, 0, 1) [a]);
      9:       return 39'(`IB_TB_DC_DATA_MEM(0, 1, 1) [a]);
      10:      return 39'(`IB_TB_DC_DATA_MEM(1, 0, 1) [a]);
      11:      return 39'(`IB_TB_DC_DATA_MEM(1, 1, 1) [a]);
      12:      return 39'(`IB_TB_DC_DATA_MEM(2, 0, 1) [a]);
      13:      return 39'(`IB_TB_DC_DATA_MEM(2, 1, 1) [a]);
      14:      return 39'(`IB_TB_DC_DATA_MEM(3, 0, 1) [a]);
      15:      return 39'(`IB_TB_DC_DATA_MEM(3, 1, 1) [a]);
      16:      return 39'(`IB_TB_DC_DATA_MEM(0, 0, 2) [a]);
      17:      return 39'(`IB_TB_DC_DATA_MEM(0, 1, 2) [a]);
      18:      return 39'(`IB_TB_DC_DATA_MEM(1, 0, 2) [a]);
      19:      return 39'(`IB_TB_DC_DATA_MEM(1, 1, 2) [a]);
      20:      return 39'(`IB_TB_DC_DATA_MEM(2, 0, 2) [a]);
      21:      return 39'(`IB_TB_DC_DATA_MEM(2, 1, 2) [a]);
      22:      return 39'(`IB_TB_DC_DATA_MEM(3, 0, 2) [a]);
      23:      return 39'(`IB_TB_DC_DATA_MEM(3, 1, 2) [a]);
      24:      return 39'(`IB_TB_DC_DATA_MEM(0, 0, 3) [a]);
      25:      return 39'(`IB_TB_DC_DATA_MEM(0, 1, 3) [a]);
      26:      return 39'(`IB_TB_DC_DATA_MEM(1, 0, 3) [a]);
      27:      return 39'(`IB_TB_DC_DATA_MEM(1, 1, 3) [a]);
      28:      return 39'(`IB_TB_DC_DATA_MEM(2, 0, 3) [a]);
      29:      return 39'(`IB_TB_DC_DATA_MEM(2, 1, 3) [a]);
      30:      return 39'(`IB_TB_DC_DATA_MEM(3, 0, 3) [a]);
      31:      return 39'(`IB_TB_DC_DATA_MEM(3, 1, 3) [a]);
`endif
      default: $fatal(1, "ib_dc_bd_if: no data word %0d of way %0d", idx, w);
    endcase
    return '0;
  endfunction

  function automatic void write_data(int unsigned w, int unsigned h, int unsigned idx,
                                     logic [38:0] v);
    int unsigned a = idx % DataMacroDepth;
    case ((idx / DataMacroDepth) * 8 + w * 2 + h)
      0:       `IB_TB_DC_DATA_MEM(0, 0, 0) [a][38:0] = v;
      1:       `IB_TB_DC_DATA_MEM(0, 1, 0) [a][38:0] = v;
      2:       `IB_TB_DC_DATA_MEM(1, 0, 0) [a][38:0] = v;
      3:       `IB_TB_DC_DATA_MEM(1, 1, 0) [a][38:0] = v;
`ifndef IB_CFG_CHANNEL
      4:       `IB_TB_DC_DATA_MEM(2, 0, 0) [a][38:0] = v;
      5:       `IB_TB_DC_DATA_MEM(2, 1, 0) [a][38:0] = v;
      6:       `IB_TB_DC_DATA_MEM(3, 0, 0) [a][38:0] = v;
      7:       `IB_TB_DC_DATA_MEM(3, 1, 0) [a][38:0] = v;
      8:       `IB_TB_DC_DATA_MEM(0, 0, 1) [a][38:0] = v;
      9:       `IB_TB_DC_DATA_MEM(0, 1, 1) [a][38:0] = v;
      10:      `IB_TB_DC_DATA_MEM(1, 0, 1) [a][38:0] = v;
      11:      `IB_TB_DC_DATA_MEM(1, 1, 1) [a][38:0] = v;
      12:      `IB_TB_DC_DATA_MEM(2, 0, 1) [a][38:0] = v;
      13:      `IB_TB_DC_DATA_MEM(2, 1, 1) [a][38:0] = v;
      14:      `IB_TB_DC_DATA_MEM(3, 0, 1) [a][38:0] = v;
      15:      `IB_TB_DC_DATA_MEM(3, 1, 1) [a][38:0] = v;
      16:      `IB_TB_DC_DATA_MEM(0, 0, 2) [a][38:0] = v;
      17:      `IB_TB_DC_DATA_MEM(0, 1, 2) [a][38:0] = v;
      18:      `IB_TB_DC_DATA_MEM(1, 0, 2) [a][38:0] = v;
      19:      `IB_TB_DC_DATA_MEM(1, 1, 2) [a][38:0] = v;
      20:      `IB_TB_DC_DATA_MEM(2, 0, 2) [a][38:0] = v;
      21:      `IB_TB_DC_DATA_MEM(2, 1, 2) [a][38:0] = v;
      22:      `IB_TB_DC_DATA_MEM(3, 0, 2) [a][38:0] = v;
      23:      `IB_TB_DC_DATA_MEM(3, 1, 2) [a][38:0] = v;
      24:      `IB_TB_DC_DATA_MEM(0, 0, 3) [a][38:0] = v;
      25:      `IB_TB_DC_DATA_MEM(0, 1, 3) [a][38:0] = v;
      26:      `IB_TB_DC_DATA_MEM(1, 0, 3) [a][38:0] = v;
      27:      `IB_TB_DC_DATA_MEM(1, 1, 3) [a][38:0] = v;
      28:      `IB_TB_DC_DATA_MEM(2, 0, 3) [a][38:0] = v;
      29:      `IB_TB_DC_DATA_MEM(2, 1, 3) [a][38:0] = v;
      30:      `IB_TB_DC_DATA_MEM(3, 0, 3) [a][38:0] = v;
      31:      `IB_TB_DC_DATA_MEM(3, 1, 3) [a][38:0] = v;
`endif
      default: $fatal(1, "ib_dc_bd_if: no data word %0d of way %0d", idx, w);
    endcase
  endfunction

  function automatic logic [31:0] read_tag(int unsigned w, int unsigned set);
    case (w)
      0:       return 32'(`IB_TB_DC_TAG_MEM(0) [set][TagW:0]);
      1:       return 32'(`IB_TB_DC_TAG_MEM(1) [set][TagW:0]);
`ifndef IB_CFG_CHANNEL
      2:       return 32'(`IB_TB_DC_TAG_MEM(2) [set][TagW:0]);
      3:       return 32'(`IB_TB_DC_TAG_MEM(3) [set][TagW:0]);
`endif
      default: $fatal(1, "ib_dc_bd_if: no way %0d", w);
    endcase
    return '0;
  endfunction

  function automatic void write_tag(int unsigned w, int unsigned set, logic [31:0] v);
    case (w)
      0:       `IB_TB_DC_TAG_MEM(0) [set][TagW:0] = v[TagW:0];
      1:       `IB_TB_DC_TAG_MEM(1) [set][TagW:0] = v[TagW:0];
`ifndef IB_CFG_CHANNEL
      2:       `IB_TB_DC_TAG_MEM(2) [set][TagW:0] = v[TagW:0];
      3:       `IB_TB_DC_TAG_MEM(3) [set][TagW:0] = v[TagW:0];
`endif
      default: $fatal(1, "ib_dc_bd_if: no way %0d", w);
    endcase
  endfunction

  function automatic int unsigned set_of(logic [31:0] addr);
    return (addr >> 5) & (Sets - 1);
  endfunction

  // Word index in a data RAM and the half of the 32-bit word at addr.
  function automatic int unsigned data_idx(logic [31:0] addr);
    return set_of(addr) * 4 + ((addr >> 3) & 3);
  endfunction

  function automatic int unsigned half_of(logic [31:0] addr);
    return (addr >> 2) & 1;
  endfunction

  // The way whose tag entry at addr's set holds addr's tag (parity not checked); -1 if none, -2
  // if several.
  function automatic int find_way(logic [31:0] addr);
    int          k = -1;
    logic [31:0] tag = addr >> (5 + IndexW);
    for (int unsigned w = 0; w < Ways; w++) begin
      if ((read_tag(w, set_of(addr)) & ((32'h1 << TagW) - 1)) == tag) k = (k == -1) ? int'(w) : -2;
    end
    return k;
  endfunction

endinterface : ib_dc_bd_if
