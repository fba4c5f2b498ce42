// ib_ram_sp: one-port synchronous RAM wrapper (technology boundary for ASAP7).
// Function: req_i with we_i writes wdata_i to word addr_i; req_i without we_i reads word addr_i.
// Latency: read data appears on rdata_o the cycle after the read request and holds until the
// next read request. After a write rdata_o is undefined until the next read. No write mask.
// Addresses at or above Depth are not allowed. Contents after power-up are undefined.
// Mapping (ib_tech_pkg): Depth x Width <= 4096 bits is a flop array with a registered read;
// larger arrays are tiled in depth (Rows) and width (Cols) onto one fakeram macro shape chosen by
// ib_tech_pkg::ib_sp_select. The flop array and the macro models hold their words in an array
// named `mem` for error injection by tests:
//   flops:  <inst>.g_flop.mem[addr]
//   macros: <inst>.g_macro.g_row[r].g_col[c].g_m.u_macro.mem[addr % MacroDepth], bits of column c
//           are data bits [c*MacroWidth +: MacroWidth] and row r = addr / MacroDepth.
module ib_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    // Clock
    input  logic             clk_i,    // clock, no reset (no control state)
    // Access port
    input  logic             req_i,    // access in this cycle
    input  logic             we_i,     // write (1) or read (0)
    input  logic [AddrW-1:0] addr_i,   // word address, below Depth
    input  logic [Width-1:0] wdata_i,  // write data
    output logic [Width-1:0] rdata_o   // read data, one cycle after a read request
);

  localparam bit UseMacro = ib_tech_pkg::ib_use_macro(Depth, Width);

  if (Depth < 2) begin : g_depth_err
    $error("ib_ram_sp: Depth must be at least 2");
  end
  if (Width < 1) begin : g_width_err
    $error("ib_ram_sp: Width must be at least 1");
  end

  if (!UseMacro) begin : g_flop
    logic [Width-1:0] mem     [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro
    localparam int unsigned Sel = ib_tech_pkg::ib_sp_select(Depth, Width);
    localparam int unsigned MacroDepth = ib_tech_pkg::SpMacros[Sel].depth;
    localparam int unsigned MacroWidth = ib_tech_pkg::SpMacros[Sel].width;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = ib_tech_pkg::ib_ceil_div(Depth, MacroDepth);
    localparam int unsigned Cols = ib_tech_pkg::ib_ceil_div(Width, MacroWidth);
    localparam int unsigned PadW = Cols * MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [MacroAddrW-1:0]           macro_addr;  // word address inside a macro
    logic [      RowW-1:0]           row_sel;  // macro row addressed by this request
    logic [      Rows-1:0]           row_ce;  // chip enable of each row
    logic [      PadW-1:0]           wdata_pad;
    logic [      Rows-1:0][PadW-1:0] row_rdata;

    ib_ram_row_dec #(
        .Depth     (Depth),
        .MacroDepth(MacroDepth)
    ) u_row_dec (
        .en_i        (req_i),
        .addr_i      (addr_i),
        .macro_addr_o(macro_addr),
        .row_o       (row_sel),
        .row_en_o    (row_ce)
    );

    ib_ram_row_mux #(
        .Rows (Rows),
        .Width(Width),
        .PadW (PadW)
    ) u_row_mux (
        .clk_i      (clk_i),
        .rd_i       (req_i && !we_i),
        .row_i      (row_sel),
        .row_rdata_i(row_rdata),
        .rdata_o    (rdata_o)
    );

    assign wdata_pad = PadW'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic            ce;
      logic [PadW-1:0] rdata_row;

      assign ce           = row_ce[r];
      assign row_rdata[r] = rdata_row;

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd                                  = wdata_pad[c*MacroWidth+:MacroWidth];
        assign rdata_row[c*MacroWidth+:MacroWidth] = rd;

        case (Sel)
          ib_tech_pkg::SP_FAKERAM7_2048X39: begin : g_m
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM7_256X32: begin : g_m
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM7_256X34: begin : g_m
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM7_128X64: begin : g_m
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM7_64X21: begin : g_m
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM7_64X25: begin : g_m
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM7_64X28: begin : g_m
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM7_256X256: begin : g_m
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM7_64X256: begin : g_m
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM_256X128: begin : g_m
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM_256X64: begin : g_m
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM_32X46: begin : g_m
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM_512X8: begin : g_m
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          ib_tech_pkg::SP_FAKERAM_64X20: begin : g_m
            fakeram_64x20 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_m
            fakeram_64x22 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  a_req_known :
  assert property (@(posedge clk_i) !$isunknown(req_i))
  else $error("ib_ram_sp: req_i unknown");
  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth))
  else $error("ib_ram_sp: address %0d at or above Depth %0d", addr_i, Depth);
  a_ctrl_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("ib_ram_sp: we_i or addr_i unknown during a request");
`endif

endmodule : ib_ram_sp
