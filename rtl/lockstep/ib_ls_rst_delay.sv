// ib_ls_rst_delay: reset delay of the checker complex: the release of an active-low reset
//   delayed by Depth clock cycles, its assertion passed at once.
// Function: Depth flops, each reset asynchronously by rst_ni, shift in a 1 once rst_ni is high;
//   rst_no is the last one ANDed with rst_ni. The assertion of rst_ni reaches rst_no without a
//   clock edge, through the gate (whatever the flops hold, also before they have seen their
//   reset at power-up) and the flops' asynchronous reset; its release reaches it after Depth
//   rising edges. rst_ni must be released synchronously to clk_i (the output of a reset
//   synchronizer), so the flops need no synchronizer of their own; the gate cannot glitch low to
//   high (the flops are 0 when rst_ni rises).
// Latency: rst_no combinational from rst_ni for the assertion; release Depth cycles.
// Handshakes: none.
module ib_ls_rst_delay #(
    parameter int unsigned Depth = 2
) (
    input  logic clk_i,
    input  logic rst_ni,  // reset to delay (synchronous release)
    output logic rst_no   // the same reset, its release Depth cycles later
);

  if (Depth < 1) begin : g_chk_depth
    $error("ib_ls_rst_delay: Depth must be at least 1");
  end

  logic [Depth-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= 1'b1;
      for (int unsigned s = 1; s < Depth; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  assign rst_no = stage_q[Depth-1] && rst_ni;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The delayed reset is never released while the reset it delays is asserted.
  a_no_early_release :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);
`endif

endmodule : ib_ls_rst_delay
