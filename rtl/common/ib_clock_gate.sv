// ib_clock_gate: integrated clock gate (technology boundary for ASAP7).
// Function: clk_o = clk_i while (en_i | test_en_i) was high at the last falling edge of clk_i,
// else low. The enable is latched while clk_i is low, so clk_o never glitches; en_i must be
// stable around the rising edge (driven by flops of the clk_i domain).
// Synthesis (SYNTHESIS defined): one ICGx1_ASAP7_75t_R cell (CLK, ENA, SE, GCLK).
// Simulation: a behavioral latch and AND gate with the same function.
// Latency: none (clk_o follows clk_i).
module ib_clock_gate (
    // Clock in
    input  logic clk_i,      // free-running clock
    // Enables
    input  logic en_i,       // functional enable, for the next clock high phase
    input  logic test_en_i,  // scan or test enable, forces the clock on
    // Gated clock out
    output logic clk_o       // gated clock
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latched;  // enable held through the high phase of clk_i

  always_latch begin
    if (!clk_i) begin
      en_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latched;

  // The latch holds the enable present just before the rising edge, for the whole high phase.
  a_latched_enable :
  assert property (@(posedge clk_i) en_latched == (en_i || test_en_i))
  else $error("ib_clock_gate: latched enable differs from the enable at the rising edge");
  a_enable_known :
  assert property (@(posedge clk_i) !$isunknown({en_i, test_en_i}))
  else $error("ib_clock_gate: enable unknown at a rising clock edge");
`endif

endmodule : ib_clock_gate
