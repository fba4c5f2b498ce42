// tb_arb: runs the arbiter tests for several numbers of requesters.
module tb_arb;
  import ib_common_tb_pkg::*;

  localparam int unsigned NumCfg = 5;

  logic [NumCfg-1:0] done;

  tb_arb_cfg #(
      .N   (1),
      .Name("arb n1")
  ) u_n1 (
      .done_o(done[0])
  );
  tb_arb_cfg #(
      .N   (2),
      .Name("arb n2")
  ) u_n2 (
      .done_o(done[1])
  );
  tb_arb_cfg #(
      .N   (3),
      .Name("arb n3")
  ) u_n3 (
      .done_o(done[2])
  );
  tb_arb_cfg #(
      .N   (5),
      .Name("arb n5")
  ) u_n5 (
      .done_o(done[3])
  );
  tb_arb_cfg #(
      .N   (8),
      .Name("arb n8")
  ) u_n8 (
      .done_o(done[4])
  );

  initial begin : watchdog
    #5ms;
    tb_fail("arb", "watchdog");
  end

  initial begin : main
    #1;  // after every test has cleared its done flag
    wait (&done);
    tb_pass("arb");
    $finish;
  end

endmodule : tb_arb
