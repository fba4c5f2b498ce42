// tb_cdc: runs the clock-crossing tests with a fast source and a slow destination, the other way
// round, and with nearly equal clocks, plus the reset synchronizer test.
module tb_cdc;
  import ib_common_tb_pkg::*;

  localparam int unsigned NumCfg = 4;

  logic [NumCfg-1:0] done;

  tb_cdc_cfg #(
      .SrcPeriod(10),
      .DstPeriod(27),
      .Name     ("cdc fast to slow")
  ) u_fs (
      .done_o(done[0])
  );
  tb_cdc_cfg #(
      .SrcPeriod(31),
      .DstPeriod(10),
      .Name     ("cdc slow to fast")
  ) u_sf (
      .done_o(done[1])
  );
  tb_cdc_cfg #(
      .SrcPeriod(20),
      .DstPeriod(21),
      .Name     ("cdc near")
  ) u_near (
      .done_o(done[2])
  );
  tb_rst_sync u_rst_sync (.done_o(done[3]));

  initial begin : watchdog
    #20ms;
    tb_fail("cdc", "watchdog");
  end

  initial begin : main
    #1;  // after every test has cleared its done flag
    wait (&done);
    tb_pass("cdc");
    $finish;
  end

endmodule : tb_cdc
