// tb_misc: runs the tests of the small cells: ib_lzc and ib_parity in several widths,
// ib_spill_reg and the behavioral ib_clock_gate.
module tb_misc;
  import ib_common_tb_pkg::*;

  localparam int unsigned NumCfg = 8;

  logic [NumCfg-1:0] done;

  tb_lzc_cfg #(
      .Width(1),
      .Name ("lzc 1")
  ) u_lzc1 (
      .done_o(done[0])
  );
  tb_lzc_cfg #(
      .Width(5),
      .Name ("lzc 5")
  ) u_lzc5 (
      .done_o(done[1])
  );
  tb_lzc_cfg #(
      .Width(8),
      .Name ("lzc 8")
  ) u_lzc8 (
      .done_o(done[2])
  );
  tb_lzc_cfg #(
      .Width(13),
      .Name ("lzc 13")
  ) u_lzc13 (
      .done_o(done[3])
  );
  tb_lzc_cfg #(
      .Width(32),
      .Name ("lzc 32")
  ) u_lzc32 (
      .done_o(done[4])
  );
  tb_lzc_cfg #(
      .Width(33),
      .Name ("lzc 33")
  ) u_lzc33 (
      .done_o(done[5])
  );
  tb_spill_reg u_spill (.done_o(done[6]));
  tb_clock_gate u_clock_gate (.done_o(done[7]));

  initial begin : watchdog
    #10ms;
    tb_fail("misc", "watchdog");
  end

  initial begin : main
    #1;  // after every test has cleared its done flag
    wait (&done);
    tb_pass("misc");
    $finish;
  end

endmodule : tb_misc
