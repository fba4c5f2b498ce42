// ib_lzc: leading-zero counter (Trailing = 0: zeros above the highest one bit) or trailing-zero
// counter (Trailing = 1: zeros below the lowest one bit) of a Width-bit vector.
// Function: cnt_o = number of zeros counted; cnt_o = Width and empty_o = 1 when in_i is zero.
// Combinational, no latency: a binary tree of $clog2(Width) levels; each node merges the
// (found, index) pairs of its two halves, the half nearer the counting end first.
// Assertions: the cell has no clock, so it carries deferred immediate assertions.
module ib_lzc #(
    parameter  int unsigned Width    = 32,
    parameter  bit          Trailing = 1'b0,
    localparam int unsigned CntW     = $clog2(Width) + 1
) (
    // Vector in
    input  logic [Width-1:0] in_i,    // vector to count
    // Count out
    output logic [ CntW-1:0] cnt_o,   // zero count, Width when in_i is zero
    output logic             empty_o  // in_i is zero
);

  localparam int unsigned Levels = $clog2(Width);
  localparam int unsigned Leaves = 1 << Levels;
  localparam int unsigned IdxW = (Levels > 0) ? Levels : 1;

  if (Width < 1) begin : g_width_err
    $error("ib_lzc: Width must be at least 1");
  end

  // Bit i of `ordered` is the i-th bit seen from the counting end; padding leaves are zero.
  logic [Leaves-1:0] ordered;
  // Tree nodes: level l has Leaves >> l nodes; node n covers leaves [n << l, (n + 1) << l).
  logic [Leaves-1:0] node_found[Levels+1];
  logic [  IdxW-1:0] node_idx  [Levels+1] [Leaves];

  always_comb begin
    ordered = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      ordered[i] = Trailing ? in_i[i] : in_i[Width-1-i];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l <= Levels; l++) begin
      node_found[l] = '0;
      for (int unsigned n = 0; n < Leaves; n++) begin
        node_idx[l][n] = '0;
      end
    end
    node_found[0] = ordered;
    for (int unsigned l = 1; l <= Levels; l++) begin
      for (int unsigned n = 0; n < (Leaves >> l); n++) begin
        node_found[l][n]    = node_found[l-1][2*n] || node_found[l-1][2*n+1];
        // Index bit l-1 says whether the first one lies in the upper half of the node.
        node_idx[l][n]      = node_idx[l-1][node_found[l-1][2*n]?2*n : 2*n+1];
        node_idx[l][n][l-1] = !node_found[l-1][2*n];
      end
    end
  end

  assign empty_o = !node_found[Levels][0];
  assign cnt_o   = empty_o ? CntW'(Width) : CntW'(node_idx[Levels][0]);

`ifndef SYNTHESIS
  // Reference count by a linear scan (simulation only).
  logic [CntW-1:0] cnt_ref;
  always_comb begin
    cnt_ref = CntW'(Width);
    for (int i = Width - 1; i >= 0; i--) begin
      if (ordered[i]) begin
        cnt_ref = CntW'(i);
      end
    end
  end

  always_comb begin
    if (!$isunknown(in_i)) begin
      a_count :
      assert final (cnt_o == cnt_ref)
      else $error("ib_lzc: count %0d, expected %0d", cnt_o, cnt_ref);
      a_empty :
      assert final (empty_o == (in_i == '0))
      else $error("ib_lzc: empty flag wrong");
    end
  end
`endif

endmodule : ib_lzc
