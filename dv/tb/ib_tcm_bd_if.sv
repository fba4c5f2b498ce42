// ib_tcm_bd_if: backdoor access to the 39-bit words of the ITCM and DTCM RAM models.
// Word location of TCM byte offset off: bank off[3], half off[2], word index off >> 4, macro row
// index / MacroDepth, macro address index % MacroDepth (ib_ram_sp tiling of the half's array).
// write39/read39 act at once (zero time); used before reset release or on idle memory. In the
// IB_TB_LS build they act on the complexes of cplx (ib_tb_paths.svh, IB_TB_TCM_WR and _RD).
// The paths come from ib_tb_paths.svh. Rows is fixed per configuration in the case list below
// and checked against the RAM wrapper's mapping at elaboration.
`include "ib_tb_paths.svh"

interface ib_tcm_bd_if;

  // IB_TB_LS build: the complexes this backdoor reaches (bit k: complex k; set by the testbench
  // top). The ib_top build has one complex.
  bit [1:0] cplx = 2'b11;

  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgDefault;
  localparam int unsigned TcmWordsPerHalf = Cfg.ItcmBytes / 16;
  localparam int unsigned Sel = ib_tech_pkg::ib_sp_select(TcmWordsPerHalf, 39);
  localparam int unsigned MacroDepth = ib_tech_pkg::SpMacros[Sel].depth;
  localparam int unsigned Rows = ib_tech_pkg::ib_ceil_div(TcmWordsPerHalf, MacroDepth);
`ifdef IB_CFG_CHANNEL
  localparam int unsigned ListedRows = 2;
`else
  localparam int unsigned ListedRows = 4;
`endif

  initial begin
    if (Cfg.ItcmBytes != Cfg.DtcmBytes) begin
      $fatal(1, "ib_tcm_bd_if: ITCM and DTCM sizes differ; the backdoor assumes one layout");
    end
  end
  initial begin
    if (!ib_tech_pkg::ib_use_macro(
            TcmWordsPerHalf, 39
        ) || Rows != ListedRows || ib_tech_pkg::SpMacros[Sel].width < 39) begin
      $fatal(1, "ib_tcm_bd_if: TCM halves map to %0d rows of %0d x %0d macros; update the list",
             Rows, MacroDepth, ib_tech_pkg::SpMacros[Sel].width);
    end
  end

  // Case selector: tcm * 32 + bank * 16 + half * 8 + row.

  function automatic int unsigned sel(int unsigned tcm, int unsigned off, int unsigned r);
    return (tcm & 1) * 32 + ((off >> 3) & 1) * 16 + ((off >> 2) & 1) * 8 + r;
  endfunction

  function automatic void write39(int unsigned tcm, int unsigned off, logic [38:0] v);
    int unsigned idx = off >> 4;
    int unsigned a = idx % MacroDepth;
    int unsigned k = sel(tcm, off, idx / MacroDepth);
    case (k)
      0:       `IB_TB_TCM_WR(itcm, 0, 0, 0, a, v);
      8:       `IB_TB_TCM_WR(itcm, 0, 1, 0, a, v);
      16:      `IB_TB_TCM_WR(itcm, 1, 0, 0, a, v);
      24:      `IB_TB_TCM_WR(itcm, 1, 1, 0, a, v);
      32:      `IB_TB_TCM_WR(dtcm, 0, 0, 0, a, v);
      40:      `IB_TB_TCM_WR(dtcm, 0, 1, 0, a, v);
      48:      `IB_TB_TCM_WR(dtcm, 1, 0, 0, a, v);
      56:      `IB_TB_TCM_WR(dtcm, 1, 1, 0, a, v);
      1:       `IB_TB_TCM_WR(itcm, 0, 0, 1, a, v);
      9:       `IB_TB_TCM_WR(itcm, 0, 1, 1, a, v);
      17:      `IB_TB_TCM_WR(itcm, 1, 0, 1, a, v);
      25:      `IB_TB_TCM_WR(itcm, 1, 1, 1, a, v);
      33:      `IB_TB_TCM_WR(dtcm, 0, 0, 1, a, v);
      41:      `IB_TB_TCM_WR(dtcm, 0, 1, 1, a, v);
      49:      `IB_TB_TCM_WR(dtcm, 1, 0, 1, a, v);
      57:      `IB_TB_TCM_WR(dtcm, 1, 1, 1, a, v);
`ifndef IB_CFG_CHANNEL
      2:       `IB_TB_TCM_WR(itcm, 0, 0, 2, a, v);
      10:      `IB_TB_TCM_WR(itcm, 0, 1, 2, a, v);
      18:      `IB_TB_TCM_WR(itcm, 1, 0, 2, a, v);
      26:      `IB_TB_TCM_WR(itcm, 1, 1, 2, a, v);
      34:      `IB_TB_TCM_WR(dtcm, 0, 0, 2, a, v);
      42:      `IB_TB_TCM_WR(dtcm, 0, 1, 2, a, v);
      50:      `IB_TB_TCM_WR(dtcm, 1, 0, 2, a, v);
      58:      `IB_TB_TCM_WR(dtcm, 1, 1, 2, a, v);
      3:       `IB_TB_TCM_WR(itcm, 0, 0, 3, a, v);
      11:      `IB_TB_TCM_WR(itcm, 0, 1, 3, a, v);
      19:      `IB_TB_TCM_WR(itcm, 1, 0, 3, a, v);
      27:      `IB_TB_TCM_WR(itcm, 1, 1, 3, a, v);
      35:      `IB_TB_TCM_WR(dtcm, 0, 0, 3, a, v);
      43:      `IB_TB_TCM_WR(dtcm, 0, 1, 3, a, v);
      51:      `IB_TB_TCM_WR(dtcm, 1, 0, 3, a, v);
      59:      `IB_TB_TCM_WR(dtcm, 1, 1, 3, a, v);
`endif
      default: $fatal(1, "ib_tcm_bd_if: offset %h outside the TCM", off);
    endcase
  endfunction

  function automatic logic [38:0] read39(int unsigned tcm, int unsigned off);
    int unsigned        idx = off >> 4;
    int unsigned        a = idx % MacroDepth;
    int unsigned        k = sel(tcm, off, idx / MacroDepth);
    logic        [38:0] v;
    v = 'x;
    case (k)
      0:       v = `IB_TB_TCM_RD(itcm, 0, 0, 0, a);
      8:       v = `IB_TB_TCM_RD(itcm, 0, 1, 0, a);
      16:      v = `IB_TB_TCM_RD(itcm, 1, 0, 0, a);
      24:      v = `IB_TB_TCM_RD(itcm, 1, 1, 0, a);
      32:      v = `IB_TB_TCM_RD(dtcm, 0, 0, 0, a);
      40:      v = `IB_TB_TCM_RD(dtcm, 0, 1, 0, a);
      48:      v = `IB_TB_TCM_RD(dtcm, 1, 0, 0, a);
      56:      v = `IB_TB_TCM_RD(dtcm, 1, 1, 0, a);
      1:       v = `IB_TB_TCM_RD(itcm, 0, 0, 1, a);
      9:       v = `IB_TB_TCM_RD(itcm, 0, 1, 1, a);
      17:      v = `IB_TB_TCM_RD(itcm, 1, 0, 1, a);
      25:      v = `IB_TB_TCM_RD(itcm, 1, 1, 1, a);
      33:      v = `IB_TB_TCM_RD(dtcm, 0, 0, 1, a);
      41:      v = `IB_TB_TCM_RD(dtcm, 0, 1, 1, a);
      49:      v = `IB_TB_TCM_RD(dtcm, 1, 0, 1, a);
      57:      v = `IB_TB_TCM_RD(dtcm, 1, 1, 1, a);
`ifndef IB_CFG_CHANNEL
      2:       v = `IB_TB_TCM_RD(itcm, 0, 0, 2, a);
      10:      v = `IB_TB_TCM_RD(itcm, 0, 1, 2, a);
      18:      v = `IB_TB_TCM_RD(itcm, 1, 0, 2, a);
      26:      v = `IB_TB_TCM_RD(itcm, 1, 1, 2, a);
      34:      v = `IB_TB_TCM_RD(dtcm, 0, 0, 2, a);
      42:      v = `IB_TB_TCM_RD(dtcm, 0, 1, 2, a);
      50:      v = `IB_TB_TCM_RD(dtcm, 1, 0, 2, a);
      58:      v = `IB_TB_TCM_RD(dtcm, 1, 1, 2, a);
      3:       v = `IB_TB_TCM_RD(itcm, 0, 0, 3, a);
      11:      v = `IB_TB_TCM_RD(itcm, 0, 1, 3, a);
      19:      v = `IB_TB_TCM_RD(itcm, 1, 0, 3, a);
      27:      v = `IB_TB_TCM_RD(itcm, 1, 1, 3, a);
      35:      v = `IB_TB_TCM_RD(dtcm, 0, 0, 3, a);
      43:      v = `IB_TB_TCM_RD(dtcm, 0, 1, 3, a);
      51:      v = `IB_TB_TCM_RD(dtcm, 1, 0, 3, a);
      59:      v = `IB_TB_TCM_RD(dtcm, 1, 1, 3, a);
`endif
      default: $fatal(1, "ib_tcm_bd_if: offset %h outside the TCM", off);
    endcase
    return v;
  endfunction

endinterface : ib_tcm_bd_if
