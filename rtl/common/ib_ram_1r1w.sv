// ib_ram_1r1w: one-read-one-write synchronous RAM wrapper (technology boundary for ASAP7).
// Function: we_i writes wdata_i to word waddr_i; re_i reads word raddr_i. One clock.
// Latency: read data appears on rdata_o the cycle after re_i and holds until the next re_i.
// A read and a write of the same word in the same cycle return the old contents (read before
// write). Addresses at or above Depth are not allowed. Contents after power-up are undefined.
// Mapping (ib_tech_pkg): Depth x Width <= 4096 bits is a flop array with a registered read;
// larger arrays are tiled in depth (Rows) and width (Cols) onto one fakeregfile shape (128x64,
// 32x46 or 64x64) chosen by ib_tech_pkg::ib_rf_select, write mask tied to all ones. Every size
// fits a tiling, so no large array falls back to flops. Words for error injection by tests:
//   flops:  <inst>.g_flop.mem[addr]
//   macros: <inst>.g_macro.g_row[r].g_col[c].g_m.u_macro.mem[addr % MacroDepth], bits of column c
//           are data bits [c*MacroWidth +: MacroWidth] and row r = addr / MacroDepth.
module ib_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    // Clock
    input  logic             clk_i,    // clock, no reset (no control state)
    // Write port
    input  logic             we_i,     // write in this cycle
    input  logic [AddrW-1:0] waddr_i,  // write word address, below Depth
    input  logic [Width-1:0] wdata_i,  // write data
    // Read port
    input  logic             re_i,     // read in this cycle
    input  logic [AddrW-1:0] raddr_i,  // read word address, below Depth
    output logic [Width-1:0] rdata_o   // read data, one cycle after re_i
);

  localparam bit UseMacro = ib_tech_pkg::ib_use_macro(Depth, Width);

  if (Depth < 2) begin : g_depth_err
    $error("ib_ram_1r1w: Depth must be at least 2");
  end
  if (Width < 1) begin : g_width_err
    $error("ib_ram_1r1w: Width must be at least 1");
  end

  if (!UseMacro) begin : g_flop
    logic [Width-1:0] mem     [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    // Reads the value before this cycle's write: read-during-write gives the old word.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro
    localparam int unsigned Sel = ib_tech_pkg::ib_rf_select(Depth, Width);
    localparam int unsigned MacroDepth = ib_tech_pkg::RfMacros[Sel].depth;
    localparam int unsigned MacroWidth = ib_tech_pkg::RfMacros[Sel].width;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = ib_tech_pkg::ib_ceil_div(Depth, MacroDepth);
    localparam int unsigned Cols = ib_tech_pkg::ib_ceil_div(Width, MacroWidth);
    localparam int unsigned PadW = Cols * MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [MacroAddrW-1:0]           macro_waddr;  // write word address inside a macro
    logic [MacroAddrW-1:0]           macro_raddr;  // read word address inside a macro
    logic [      RowW-1:0]           wrow_sel;  // macro row written
    logic [      RowW-1:0]           rrow_sel;  // macro row read
    logic [      Rows-1:0]           row_wen;  // write enable of each row
    logic [      Rows-1:0]           row_ren;  // read enable of each row
    logic [      PadW-1:0]           wdata_pad;
    logic [      Rows-1:0][PadW-1:0] row_rdata;

    ib_ram_row_dec #(
        .Depth     (Depth),
        .MacroDepth(MacroDepth)
    ) u_wrow_dec (
        .en_i        (we_i),
        .addr_i      (waddr_i),
        .macro_addr_o(macro_waddr),
        .row_o       (wrow_sel),
        .row_en_o    (row_wen)
    );

    ib_ram_row_dec #(
        .Depth     (Depth),
        .MacroDepth(MacroDepth)
    ) u_rrow_dec (
        .en_i        (re_i),
        .addr_i      (raddr_i),
        .macro_addr_o(macro_raddr),
        .row_o       (rrow_sel),
        .row_en_o    (row_ren)
    );

    ib_ram_row_mux #(
        .Rows (Rows),
        .Width(Width),
        .PadW (PadW)
    ) u_row_mux (
        .clk_i      (clk_i),
        .rd_i       (re_i),
        .row_i      (rrow_sel),
        .row_rdata_i(row_rdata),
        .rdata_o    (rdata_o)
    );

    assign wdata_pad = PadW'(wdata_i);

    logic unused_wrow;
    assign unused_wrow = ^wrow_sel;

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic            wen;
      logic            ren;
      logic [PadW-1:0] rdata_row;

      assign wen          = row_wen[r];
      assign ren          = row_ren[r];
      assign row_rdata[r] = rdata_row;

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd                                  = wdata_pad[c*MacroWidth+:MacroWidth];
        assign rdata_row[c*MacroWidth+:MacroWidth] = rd;

        case (Sel)
          ib_tech_pkg::RF_FAKEREGFILE_128X64: begin : g_m
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd),
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1)
            );
          end
          ib_tech_pkg::RF_FAKEREGFILE_32X46: begin : g_m
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd),
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_m
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd),
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge clk_i) !$isunknown({we_i, re_i}))
  else $error("ib_ram_1r1w: we_i or re_i unknown");
  a_waddr_range :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Depth))
  else $error("ib_ram_1r1w: write address %0d at or above Depth %0d", waddr_i, Depth);
  a_raddr_range :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Depth))
  else $error("ib_ram_1r1w: read address %0d at or above Depth %0d", raddr_i, Depth);
`endif

endmodule : ib_ram_1r1w
