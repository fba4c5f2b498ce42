// ib_rst_sync: reset synchronizer: asynchronous assertion, synchronous release.
// Function: rst_no falls as soon as rst_ni falls (no clock needed) and rises Stages rising edges
// of clk_i after rst_ni rises. test_mode_i = 1 bypasses the flops (rst_no = rst_ni) so that scan
// test controls the reset directly.
// Latency: assertion immediate; release after Stages (default two) clock edges.
module ib_rst_sync #(
    parameter int unsigned Stages = 2
) (
    // Clock of the domain whose reset is released
    input  logic clk_i,        // destination clock
    // Reset in and out
    input  logic rst_ni,       // asynchronous reset, active low
    input  logic test_mode_i,  // bypass for scan test
    output logic rst_no        // reset of the clk_i domain, active low, released synchronously
);

  if (Stages < 2) begin : g_stages_err
    $error("ib_rst_sync: Stages must be at least 2");
  end

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = test_mode_i ? rst_ni : sync_q[Stages-1];

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_assert_async :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("ib_rst_sync: reset out high while reset in low");
  a_release_sync :
  assert property (@(posedge clk_i) !test_mode_i && $rose(rst_no) |-> $past(rst_ni, Stages))
  else $error("ib_rst_sync: reset released early");
  a_test_mode_known :
  assert property (@(posedge clk_i) !$isunknown(test_mode_i))
  else $error("ib_rst_sync: test_mode_i unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_rst_sync
