// ib_dbg_trig_cmp_formal: proof harness of ib_dbg_trig_cmp for SymbiYosys, free base, offset
// and TADDR. Properties (one expression each, for every match kind): the comparator's answer
// equals the run-control debug chapter's definition on the address a = base + offset (mod
// 2^32): a == TADDR, (a & ~M) == (TADDR & ~M) with M = TADDR ^ (TADDR + 1), a >= TADDR and
// a < TADDR, unsigned. The carry-save magnitude test is also an immediate assertion in
// ib_dbg_trig_cmp, run in Verilator.
module ib_dbg_trig_cmp_formal
  import ib_dbg_trig_pkg::*;
(
    input logic [31:0] base_i,    // free base
    input logic [31:0] offset_i,  // free offset
    input logic [31:0] taddr_i    // free TADDR
);

  localparam int unsigned Kinds = 4;

  logic [     32:0] sum;
  logic [     31:0] a;
  logic [     31:0] m;
  logic [Kinds-1:0] match;

  assign sum = {1'b0, base_i} + {1'b0, offset_i};
  assign a   = sum[31:0];
  assign m   = taddr_i ^ (taddr_i + 32'd1);

  for (genvar k = 0; k < Kinds; k++) begin : g_kind
    ib_dbg_trig_cmp u_cmp (
        .base_i  (base_i),
        .offset_i(offset_i),
        .sum_i   (sum),
        .taddr_i (taddr_i),
        .match_i (ib_trig_match_e'(k)),
        .match_o (match[k])
    );
  end

  always_comb begin
    p_eq : assert (match[TRIG_MATCH_EQ] == (a == taddr_i));
    p_mask : assert (match[TRIG_MATCH_MASK] == ((a & ~m) == (taddr_i & ~m)));
    p_ge : assert (match[TRIG_MATCH_GE] == (a >= taddr_i));
    p_lt : assert (match[TRIG_MATCH_LT] == (a < taddr_i));
  end

endmodule : ib_dbg_trig_cmp_formal
