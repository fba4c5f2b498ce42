// tb_fifo: runs the ib_fifo random test in several depths, registered and fall-through.
module tb_fifo;
  import ib_common_tb_pkg::*;

  localparam int unsigned NumCfg = 8;

  logic [NumCfg-1:0] done;

  tb_fifo_cfg #(
      .Depth      (1),
      .FallThrough(1'b0),
      .Name       ("fifo d1")
  ) u_d1 (
      .done_o(done[0])
  );
  tb_fifo_cfg #(
      .Depth      (1),
      .FallThrough(1'b1),
      .Name       ("fifo d1 ft")
  ) u_d1ft (
      .done_o(done[1])
  );
  tb_fifo_cfg #(
      .Depth      (2),
      .FallThrough(1'b0),
      .Name       ("fifo d2")
  ) u_d2 (
      .done_o(done[2])
  );
  tb_fifo_cfg #(
      .Depth      (3),
      .FallThrough(1'b0),
      .Name       ("fifo d3")
  ) u_d3 (
      .done_o(done[3])
  );
  tb_fifo_cfg #(
      .Depth      (3),
      .FallThrough(1'b1),
      .Name       ("fifo d3 ft")
  ) u_d3ft (
      .done_o(done[4])
  );
  tb_fifo_cfg #(
      .Depth      (6),
      .FallThrough(1'b0),
      .Name       ("fifo d6")
  ) u_d6 (
      .done_o(done[5])
  );
  tb_fifo_cfg #(
      .Depth      (5),
      .FallThrough(1'b1),
      .Name       ("fifo d5 ft")
  ) u_d5ft (
      .done_o(done[6])
  );
  tb_fifo_cfg #(
      .Depth      (8),
      .FallThrough(1'b0),
      .Name       ("fifo d8")
  ) u_d8 (
      .done_o(done[7])
  );

  initial begin : watchdog
    #5ms;
    tb_fail("fifo", "watchdog");
  end

  initial begin : main
    #1;  // after every test has cleared its done flag
    wait (&done);
    tb_pass("fifo");
    $finish;
  end

endmodule : tb_fifo
