// ib_ram_row_mux: read data of a RAM wrapper tiled onto macro rows (ib_ram_sp, ib_ram_1r1w).
// The row of the last read (row_i in a cycle with rd_i) is registered and selects that row's
// padded macro outputs; rdata_o is their low Width bits (the padding columns above Width are
// read and dropped). Latency: the row register follows the macros' one-cycle read latency, so
// rdata_o is the word read in the previous read cycle and holds with the macro outputs.
module ib_ram_row_mux #(
    parameter int unsigned Rows = 1,  // macro rows
    parameter int unsigned Width = 32,  // bits of a word
    parameter int unsigned PadW = 32,  // bits of a row of macros (Width padded)
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1
) (
    // Clock
    input  logic                       clk_i,        // clock (datapath only)
    // Read request
    input  logic                       rd_i,         // read in this cycle
    input  logic [ RowW-1:0]           row_i,        // row read
    // Macro outputs and read data
    input  logic [ Rows-1:0][PadW-1:0] row_rdata_i,  // outputs of each row of macros
    output logic [Width-1:0]           rdata_o       // word read
);

  if (PadW < Width) begin : g_pad_err
    $error("ib_ram_row_mux: PadW below Width");
  end

  logic [RowW-1:0] row_q;  // row of the last read

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      row_q <= row_i;
    end
  end

  if (Rows > 1) begin : g_mux
    assign rdata_o = row_rdata_i[row_q][Width-1:0];
  end else begin : g_single
    assign rdata_o = row_rdata_i[0][Width-1:0];
    logic unused_row;
    assign unused_row = ^row_q;
  end

  if (PadW > Width) begin : g_pad
    logic unused_pad;
    always_comb begin
      unused_pad = 1'b0;
      for (int unsigned r = 0; r < Rows; r++) begin
        unused_pad = unused_pad ^ (^row_rdata_i[r][PadW-1:Width]);
      end
    end
  end

`ifndef SYNTHESIS
  a_rd_known :
  assert property (@(posedge clk_i) !$isunknown(rd_i))
  else $error("ib_ram_row_mux: rd_i unknown");
  a_row_range :
  assert property (@(posedge clk_i) rd_i |-> 32'(row_i) < Rows)
  else $error("ib_ram_row_mux: row %0d beyond the rows", row_i);
`endif

endmodule : ib_ram_row_mux
