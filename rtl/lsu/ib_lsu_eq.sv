// ib_lsu_eq: equality of two W-bit values, a balanced tree of four-input ANDs.
// Function: eq_o = (a_i == b_i): the bitwise matches, then four-input ANDs level by level. The
//   matches and the partial ANDs of each level are kept nets (synthesis keeps them as cut
//   points): logic optimization does not know the late arrival of an input (the forwarded base
//   register, a DMA write address) and would otherwise map the compare as a chain of wide
//   gates. With a constant b_i (a window base) the matches are the bits of a_i or their
//   inverses.
// Latency: combinational.
// Handshakes: none.
module ib_lsu_eq #(
    parameter int unsigned W = 16
) (
    input  logic [W-1:0] a_i,
    input  logic [W-1:0] b_i,
    output logic         eq_o
);

  // Levels of four-input nodes: W, then ceil(W / 4), ... down to one node.
  localparam int unsigned Levels = (W > 1) ? ($clog2(W) + 1) / 2 : 1;

  function automatic int unsigned nodes(int unsigned l);
    int unsigned n = W;
    for (int unsigned k = 0; k < l; k++) n = (n + 3) / 4;
    return n;
  endfunction

  (* keep *) logic [W-1:0] lvl[Levels+1];

  assign lvl[0] = ~(a_i ^ b_i);

  for (genvar l = 0; l < Levels; l++) begin : g_level
    for (genvar j = 0; j < W; j++) begin : g_node
      if (j < nodes(l + 1)) begin : g_and
        localparam int unsigned Lo = 4 * j;
        localparam int unsigned Hi = (4 * j + 3 < nodes(l)) ? 4 * j + 3 : nodes(l) - 1;
        assign lvl[l+1][j] = &lvl[l][Hi:Lo];
      end else begin : g_none
        assign lvl[l+1][j] = 1'b0;
      end
    end
  end

  assign eq_o = lvl[Levels][0];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({a_i, b_i})) begin
      a_eq :
      assert final (eq_o == (a_i == b_i))
      else $error("ib_lsu_eq: %b for %h and %h", eq_o, a_i, b_i);
    end
  end
`endif

endmodule : ib_lsu_eq
