// ib_parity: even parity over Width bits: parity_o makes the number of ones in
// {parity_o, data_i} even (parity_o = XOR of all data bits). Combinational, no latency.
// Assertions: the cell has no clock, so it carries deferred immediate assertions.
module ib_parity #(
    parameter int unsigned Width = 32
) (
    // Data in
    input  logic [Width-1:0] data_i,   // protected bits
    // Parity out
    output logic             parity_o  // even parity bit
);

  if (Width < 1) begin : g_width_err
    $error("ib_parity: Width must be at least 1");
  end

  assign parity_o = ^data_i;

`ifndef SYNTHESIS
  // Population count form: the total number of ones is even.
  always_comb begin
    if (!$isunknown(data_i)) begin
      a_even :
      assert final ((($countones(data_i) + 32'(parity_o)) & 32'd1) == 32'd0)
      else $error("ib_parity: odd total parity");
    end
  end
`endif

endmodule : ib_parity
