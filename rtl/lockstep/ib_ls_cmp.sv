// ib_ls_cmp: registered comparators of the lockstep unit, one per compare group.
// Function: each group's vectors from the main complex (delayed) and the checker complex are
//   compared bit by bit (XOR) and the differences ORed into one flag per group (mis_q_o).
//   force_i[g] inverts bit force_bit_i of the main vector of group g (the self-test's forced
//   difference, walked across every bit position), so the same XOR, OR tree and flop must flag
//   it. A second OR tree per group (rest_q_o) ORs the differences of every bit but the forced
//   one, so that the real comparison of a forced group goes on in its forced cycles (without
//   the forced bit); outside them it equals mis_q_o.
// Latency: mis_q_o[g] and rest_q_o[g] are the compare of the previous cycle's vectors (one
//   register stage).
// Handshakes: none; en_i low clears the flags (nothing compared).
module ib_ls_cmp #(
    parameter  int unsigned Groups = 8,
    parameter  int unsigned W      = 8,
    localparam int unsigned BitW   = (W > 1) ? $clog2(W) : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     en_i,         // compare this cycle
    input  logic [Groups-1:0][W-1:0] main_i,       // main complex, delayed
    input  logic [Groups-1:0][W-1:0] chk_i,        // checker complex
    input  logic [Groups-1:0]        force_i,      // self-test: forced difference in group g
    input  logic [  BitW-1:0]        force_bit_i,  // bit position of the forced difference
    output logic [Groups-1:0]        mis_q_o,      // registered mismatch per group
    output logic [Groups-1:0]        rest_q_o      // the same without the forced bit
);

  logic [     W-1:0]        force_vec;  // one-hot: the forced bit position
  logic [Groups-1:0][W-1:0] diff_bits;
  logic [Groups-1:0]        diff;
  logic [Groups-1:0][W-1:0] rest_bits;  // real differences, the forced bit masked
  logic [Groups-1:0]        rest;

  assign force_vec = W'(1) << force_bit_i;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      diff_bits[g] = main_i[g] ^ chk_i[g] ^ (force_i[g] ? force_vec : '0);
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      diff[g] = |diff_bits[g];
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      rest_bits[g] = (main_i[g] ^ chk_i[g]) & ~(force_i[g] ? force_vec : '0);
      rest[g]      = |rest_bits[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mis_q_o  <= '0;
      rest_q_o <= '0;
    end else begin
      mis_q_o  <= en_i ? diff : '0;
      rest_q_o <= en_i ? rest : '0;
    end
  end

endmodule : ib_ls_cmp
