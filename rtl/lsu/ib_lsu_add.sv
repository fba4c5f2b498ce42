// ib_lsu_add: W-bit adder of the load-store unit's address path, a Kogge-Stone carry tree.
// Function: sum_o = a_i + b_i (modulo 2**W). The generate and transmit terms of every prefix
//   level are kept nets (synthesis keeps them as cut points): logic optimization does not know
//   the late arrival of the forwarded base register and would otherwise map the carries as an
//   area-saving chain. Depth: one generate/propagate level, log2(W) prefix levels, the sum XOR.
//   The cell is kept as a module of its own (keep_hierarchy), so that each instance drives only
//   its own loads (the request addresses, the D-cache row, the address decode).
// Latency: combinational.
// Handshakes: none.
(* keep_hierarchy *)
module ib_lsu_add #(
    parameter int unsigned W = 32
) (
    input  logic [W-1:0] a_i,
    input  logic [W-1:0] b_i,
    output logic [W-1:0] sum_o
);

  localparam int unsigned Levels = (W > 1) ? $clog2(W) : 1;

  // Bit terms: generate a & b, transmit a | b (the carry's propagate), half sum a ^ b. Level l
  // (kept from level 1 up): generate and transmit of the group of 2**l bits ending at each bit.
  logic [W-1:0] half;
  logic [W-1:0] gen0;
  logic [W-1:0] trans0;
  (* keep *)logic [W-1:0] gen    [Levels+1];
  (* keep *)logic [W-1:0] trans  [Levels+1];

  assign half   = a_i ^ b_i;
  assign gen0   = a_i & b_i;
  assign trans0 = a_i | b_i;

  for (genvar l = 0; l < Levels; l++) begin : g_level
    for (genvar i = 0; i < W; i++) begin : g_bit
      logic g_in;
      logic t_in;
      if (l == 0) begin : g_bits
        assign g_in = gen0[i];
        assign t_in = trans0[i];
      end else begin : g_group
        assign g_in = gen[l][i];
        assign t_in = trans[l][i];
      end
      if (i >= (1 << l)) begin : g_comb
        logic g_lo;
        if (l == 0) begin : g_lo_bits
          assign g_lo = gen0[i-1];
        end else begin : g_lo_group
          assign g_lo = gen[l][i-(1<<l)];
        end
        logic t_lo;
        if (l == 0) begin : g_tlo_bits
          assign t_lo = trans0[i-1];
        end else begin : g_tlo_group
          assign t_lo = trans[l][i-(1<<l)];
        end
        assign gen[l+1][i]   = g_in | (t_in & g_lo);
        assign trans[l+1][i] = t_in & t_lo;
      end else begin : g_pass
        assign gen[l+1][i]   = g_in;
        assign trans[l+1][i] = t_in;
      end
    end
  end

  // Level 0 of the kept arrays is not used (the bit terms are not kept).
  assign gen[0]   = '0;
  assign trans[0] = '0;

  // Carry into bit i: the generate of bits i-1 to 0.
  logic unused_top;

  assign sum_o[0] = half[0];
  if (W > 1) begin : g_sum
    assign sum_o[W-1:1] = half[W-1:1] ^ gen[Levels][W-2:0];
  end
  assign unused_top = ^{gen[Levels][W-1], trans[Levels], gen[0], trans[0]};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({a_i, b_i})) begin
      a_sum :
      assert final (sum_o == W'(a_i + b_i))
      else $error("ib_lsu_add: sum %h of %h and %h", sum_o, a_i, b_i);
    end
  end
`endif

endmodule : ib_lsu_add
