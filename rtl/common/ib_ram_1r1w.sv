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

    logic [MacroAddrW-1:0] macro_waddr;  // write word address inside a macro
    logic [MacroAddrW-1:0] macro_raddr;  // read word address inside a macro
    logic [      RowW-1:0] wrow_sel;  // macro row written
    logic [      RowW-1:0] rrow_sel;  // macro row read
    logic [      RowW-1:0] rrow_q;  // macro row of the last read
    logic [      PadW-1:0] wdata_pad;
    logic [      PadW-1:0] row_rdata                                         [Rows];

    if (AddrW > MacroAddrW) begin : g_row_addr
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
      assign wrow_sel    = waddr_i[AddrW-1:MacroAddrW];
      assign rrow_sel    = raddr_i[AddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign macro_waddr = MacroAddrW'(waddr_i);
      assign macro_raddr = MacroAddrW'(raddr_i);
      assign wrow_sel    = '0;
      assign rrow_sel    = '0;
    end

    assign wdata_pad = PadW'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow_sel;
      end
    end

    assign rdata_o = row_rdata[rrow_q][Width-1:0];

    if (PadW > Width) begin : g_pad
      logic unused_pad;
      always_comb begin
        unused_pad = 1'b0;
        for (int unsigned r = 0; r < Rows; r++) begin
          unused_pad = unused_pad ^ (^row_rdata[r][PadW-1:Width]);
        end
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic            wen;
      logic            ren;
      logic [PadW-1:0] rdata_row;

      assign wen          = we_i && (wrow_sel == RowW'(r));
      assign ren          = re_i && (rrow_sel == RowW'(r));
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
