// ICGx1_ASAP7_75t_R: behavioral model of the ASAP7 integrated clock-gating cell of the same name
// (pins as in the cell library). Elaboration takes it as a black box and synthesis reads the
// cell's liberty view, leaving this file out; ib_clock_gate instances it only when SYNTHESIS is
// defined, so simulation does not use it either.
// Function: GCLK = CLK while (ENA | SE) was high at the last falling edge of CLK.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,  // clock
    input  logic ENA,  // functional enable
    input  logic SE,   // scan enable
    output logic GCLK  // gated clock
);

  logic en_latched;

  always_latch begin
    if (!CLK) begin
      en_latched = ENA || SE;
    end
  end

  assign GCLK = CLK && en_latched;

endmodule : ICGx1_ASAP7_75t_R
