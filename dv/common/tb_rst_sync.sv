// tb_rst_sync: directed test of ib_rst_sync: reset asserted at random points of the clock
// period appears at once on rst_no (without a clock edge); release takes exactly two rising
// edges; with test_mode_i the output follows the input directly.
module tb_rst_sync (
    output logic done_o  // the test has finished without a failure
);
  import ib_common_tb_pkg::*;

  localparam string Name = "rst_sync";

  logic clk;
  logic clk_en;
  logic rst_n;
  logic test_mode;
  logic rst_out_n;

  ib_rst_sync u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_mode_i(test_mode),
      .rst_no     (rst_out_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk && clk_en;
  end

  initial begin : main
    done_o    = 1'b0;
    clk_en    = 1'b1;
    test_mode = 1'b0;
    rst_n     = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    for (int unsigned k = 0; k < 200; k++) begin
      int unsigned edges;
      #($urandom_range(8) + 1);
      // Assertion without a clock: stop the clock first on some rounds.
      clk_en = ($urandom_range(3) != 0);
      rst_n  = 1'b0;
      #1;
      if (rst_out_n !== 1'b0) tb_fail(Name, "reset not asserted asynchronously");
      #(20 + $urandom_range(20));
      if (rst_out_n !== 1'b0) tb_fail(Name, "reset released while input low");
      clk_en = 1'b1;
      @(posedge clk);
      #($urandom_range(8) + 1);
      rst_n = 1'b1;
      edges = 0;
      while (rst_out_n !== 1'b1) begin
        @(posedge clk);
        #1;
        edges++;
        if (edges > 2) tb_fail(Name, "release took more than two edges");
      end
      if (edges != 2) tb_fail(Name, $sformatf("release after %0d edges, expected 2", edges));
      repeat ($urandom_range(3)) @(posedge clk);
    end
    // Test-mode bypass.
    // Inputs change between clock edges (never in the time step of an edge).
    @(posedge clk);
    #2;
    test_mode = 1'b1;
    repeat (20) begin
      rst_n = 1'($urandom_range(1));
      #1;
      if (rst_out_n !== rst_n) tb_fail(Name, "test mode does not bypass");
      @(posedge clk);
      #($urandom_range(8) + 1);
    end
    rst_n = 1'b0;
    #2;
    test_mode = 1'b0;
    @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    if (rst_out_n !== 1'b1) tb_fail(Name, "not released after test mode");
    done_o = 1'b1;
  end

endmodule : tb_rst_sync
