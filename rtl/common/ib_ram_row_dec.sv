// ib_ram_row_dec: address decode of a RAM wrapper tiled onto macro rows (ib_ram_sp, ib_ram_1r1w).
// The low address bits address the word inside a macro (macro_addr_o); the high bits select
// the row of macros (row_o), and row_en_o enables that row only, when en_i is high.
// Combinational, no latency.
module ib_ram_row_dec #(
    parameter int unsigned Depth = 256,  // words of the array
    parameter int unsigned MacroDepth = 64,  // words of one macro
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned MacroAddrW = $clog2(MacroDepth),
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth,
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1
) (
    // Access
    input  logic                  en_i,          // access in this cycle
    input  logic [     AddrW-1:0] addr_i,        // word address, below Depth
    // Decoded
    output logic [MacroAddrW-1:0] macro_addr_o,  // word address inside a macro
    output logic [      RowW-1:0] row_o,         // macro row addressed
    output logic [      Rows-1:0] row_en_o       // enable of each row
);

  if (MacroDepth < 2 || (MacroDepth & (MacroDepth - 1)) != 0) begin : g_mdepth_err
    $error("ib_ram_row_dec: MacroDepth must be a power of two of at least 2");
  end

  if (AddrW > MacroAddrW) begin : g_row_addr
    assign macro_addr_o = addr_i[MacroAddrW-1:0];
    assign row_o        = RowW'(addr_i[AddrW-1:MacroAddrW]);
  end else begin : g_one_row
    assign macro_addr_o = MacroAddrW'(addr_i);
    assign row_o        = '0;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_en
    assign row_en_o[r] = en_i && (row_o == RowW'(r));
  end

`ifndef SYNTHESIS
  // No clock: deferred immediate assertion.
  always_comb begin
    if (!$isunknown({en_i, row_en_o})) begin
      a_one_row :
      assert final ($onehot0(row_en_o) && (en_i == (row_en_o != '0)))
      else $error("ib_ram_row_dec: not exactly the addressed row enabled");
    end
  end
`endif

endmodule : ib_ram_row_dec
