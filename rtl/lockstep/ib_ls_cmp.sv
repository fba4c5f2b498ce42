// ib_ls_cmp: registered comparators of the lockstep unit, one per compare group.
// Function: each group's vectors from the main complex (delayed) and the checker complex are
//   compared bit by bit; force_i[g] inverts bit 0 of the main vector of group g (the self-test's
//   forced difference), so the same XOR and OR tree and the same flop must flag it.
// Latency: mis_q_o[g] is the compare of the previous cycle's vectors (one register stage).
// Handshakes: none; en_i low clears the flags (nothing compared).
module ib_ls_cmp #(
    parameter int unsigned Groups = 8,
    parameter int unsigned W      = 8
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     en_i,     // compare this cycle
    input  logic [Groups-1:0][W-1:0] main_i,   // main complex, delayed
    input  logic [Groups-1:0][W-1:0] chk_i,    // checker complex
    input  logic [Groups-1:0]        force_i,  // self-test: forced difference in bit 0
    output logic [Groups-1:0]        mis_q_o   // registered mismatch per group
);

  logic [Groups-1:0] diff;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      diff[g] = |(main_i[g] ^ chk_i[g] ^ W'(force_i[g]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mis_q_o <= '0;
    end else begin
      mis_q_o <= en_i ? diff : '0;
    end
  end

endmodule : ib_ls_cmp
