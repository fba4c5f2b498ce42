// ib_sync: flop synchronizer of Stages flops (default two) for Width independent bits entering
// the clk_i domain. Each bit is synchronized on its own: use it only for signals whose bits do
// not need to arrive together (levels, toggles, Gray codes).
// Latency: Stages to Stages + 1 cycles of clk_i. Reset value ResetValue on every bit.
// The flops are plain flops of the standard-cell library (ASAP7 has no synchronizer cell); the
// register names sync_q mark them for constraints and CDC checks.
module ib_sync #(
    parameter int unsigned Stages     = 2,
    parameter bit          ResetValue = 1'b0,
    parameter int unsigned Width      = 1
) (
    // Destination clock and reset
    input  logic             clk_i,   // destination clock
    input  logic             rst_ni,  // asynchronous reset of the destination domain, active low
    // Signal
    input  logic [Width-1:0] d_i,     // asynchronous input
    output logic [Width-1:0] q_o      // synchronized output
);

  if (Stages < 2) begin : g_stages_err
    $error("ib_sync: Stages must be at least 2");
  end

  logic [Stages-1:0][Width-1:0] sync_q;  // stage 0 samples d_i

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Stages; s++) begin
        sync_q[s] <= {Width{ResetValue}};
      end
    end else begin
      sync_q[0] <= d_i;
      for (int unsigned s = 1; s < Stages; s++) begin
        sync_q[s] <= sync_q[s-1];
      end
    end
  end

  assign q_o = sync_q[Stages-1];

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_o == $past(sync_q[0], Stages - 1))
  else $error("ib_sync: output is not the first stage delayed by Stages - 1 cycles");
  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(q_o))
  else $error("ib_sync: output unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_sync
