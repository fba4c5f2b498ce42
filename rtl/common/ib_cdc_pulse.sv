// ib_cdc_pulse: pulse synchronizer between two unrelated clocks (toggle method).
// Function: each src_pulse_i cycle flips a toggle flop in the source domain; the toggle level
// crosses through ib_sync (two flops) and every change of the synchronized level gives one
// dst_pulse_o cycle.
// Latency: 2 to 3 dst_clk_i cycles after the source edge.
// Minimum pulse spacing: consecutive source pulses must be at least 2 dst_clk_i periods plus
// 1 src_clk_i period apart. Closer pulses are merged or lost (there is no handshake back).
// Resets: assert both resets together; a reset of one side only can give one spurious or one
// lost pulse.
module ib_cdc_pulse (
    // Source domain
    input  logic src_clk_i,    // source clock
    input  logic src_rst_ni,   // source reset, asynchronous, active low
    input  logic src_pulse_i,  // one-cycle event
    // Destination domain
    input  logic dst_clk_i,    // destination clock
    input  logic dst_rst_ni,   // destination reset, asynchronous, active low
    output logic dst_pulse_o   // one dst_clk_i cycle per source event
);

  logic src_toggle_q;  // flips on every source pulse
  logic dst_toggle;  // src_toggle_q synchronized to dst_clk_i
  logic dst_toggle_q;  // dst_toggle one cycle later

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_q <= !src_toggle_q;
    end
  end

  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b0),
      .Width     (1)
  ) u_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_toggle_q),
      .q_o   (dst_toggle)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle;
    end
  end

  assign dst_pulse_o = dst_toggle ^ dst_toggle_q;

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_dst_single_cycle :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_pulse_o |=> !dst_pulse_o)
  else $error("ib_cdc_pulse: destination pulse longer than one cycle");
  a_src_known :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) !$isunknown(src_pulse_i))
  else $error("ib_cdc_pulse: source pulse unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_cdc_pulse
