// ib_ls_delay: delay line of the lockstep unit: Depth register stages of W bits.
// Function: q_o is d_i of Depth cycles earlier. The stages are datapath registers loaded in
//   every cycle and not reset: the lockstep unit compares nothing until the line has been filled
//   after its reset (ib_ls_ctrl waits Depth cycles), and the checker complex takes its resets
//   from ib_ls_rst_delay, not from this line.
// Latency: Depth cycles; no handshake.
module ib_ls_delay #(
    parameter int unsigned W     = 1,
    parameter int unsigned Depth = 2
) (
    input  logic         clk_i,
    input  logic [W-1:0] d_i,
    output logic [W-1:0] q_o
);

  if (Depth < 1) begin : g_chk_depth
    $error("ib_ls_delay: Depth must be at least 1");
  end

  logic [Depth-1:0][W-1:0] stage_q;

  always_ff @(posedge clk_i) begin
    stage_q[0] <= d_i;
    for (int unsigned s = 1; s < Depth; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
  end

  assign q_o = stage_q[Depth-1];

endmodule : ib_ls_delay
