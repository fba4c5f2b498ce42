// tb_clock_gate: test of the behavioral ib_clock_gate: with random enables changed after each
// rising edge (as from flops), the gated clock has a pulse in exactly the cycles whose enable or
// test enable was high before the rising edge, its high phase equals the input's, and it never
// rises while the input clock is low.
module tb_clock_gate (
    output logic done_o  // the test has finished without a failure
);
  import ib_common_tb_pkg::*;

  localparam string Name = "clock_gate";

  logic clk;
  logic en;
  logic test_en;
  logic gclk;

  ib_clock_gate u_dut (
      .clk_i    (clk),
      .en_i     (en),
      .test_en_i(test_en),
      .clk_o    (gclk)
  );

  int unsigned gated_edges;
  int unsigned expected_edges;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge gclk) begin
    gated_edges++;
    if (clk !== 1'b1) tb_fail(Name, "gated clock rose while the clock was low");
  end

  always @(negedge gclk) begin
    if (clk !== 1'b0) tb_fail(Name, "gated clock fell while the clock was high");
  end

  initial begin : main
    done_o         = 1'b0;
    en             = 1'b0;
    test_en        = 1'b0;
    gated_edges    = 0;
    expected_edges = 0;
    @(negedge clk);
    for (int unsigned cyc = 0; cyc < 5000; cyc++) begin
      @(posedge clk);
      #1;
      if (gated_edges != expected_edges) begin
        tb_fail(Name, $sformatf(
                "cycle %0d: %0d gated edges, expected %0d", cyc, gated_edges, expected_edges));
      end
      // A glitch on the enable while the clock is high must not reach the gated clock.
      en = !en;
      #1;
      en = !en;
      #1;
      en      = 1'($urandom_range(1));
      test_en = ($urandom_range(7) == 0);
      if (en || test_en) expected_edges++;
    end
    done_o = 1'b1;
  end

endmodule : tb_clock_gate
