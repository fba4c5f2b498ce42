// tb_ram: runs the RAM wrapper tests in flop and macro configurations, including tilings in
// depth (4096 x 39, 1024 x 64, 3000 x 39), in width (128 x 100, 64 x 100) and with padding.
module tb_ram;
  import ib_common_tb_pkg::*;
  import ib_tech_pkg::*;

  localparam int unsigned NumCfg = 12;

  logic [NumCfg-1:0] done;

  tb_ram_sp_cfg #(
      .Depth   (64),
      .Width   (32),
      .ExpShape(-1),
      .Name    ("ram_sp 64x32")
  ) u_sp0 (
      .done_o(done[0])
  );
  tb_ram_sp_cfg #(
      .Depth   (48),
      .Width   (20),
      .ExpShape(-1),
      .Name    ("ram_sp 48x20")
  ) u_sp1 (
      .done_o(done[1])
  );
  tb_ram_sp_cfg #(
      .Depth   (4096),
      .Width   (39),
      .ExpShape(SP_FAKERAM7_2048X39),
      .Name    ("ram_sp 4096x39")
  ) u_sp2 (
      .done_o(done[2])
  );
  tb_ram_sp_cfg #(
      .Depth   (1024),
      .Width   (64),
      .ExpShape(SP_FAKERAM_256X64),
      .Name    ("ram_sp 1024x64")
  ) u_sp3 (
      .done_o(done[3])
  );
  tb_ram_sp_cfg #(
      .Depth   (512),
      .Width   (39),
      .ExpShape(SP_FAKERAM_256X64),
      .Name    ("ram_sp 512x39")
  ) u_sp4 (
      .done_o(done[4])
  );
  tb_ram_sp_cfg #(
      .Depth   (3000),
      .Width   (39),
      .ExpShape(SP_FAKERAM7_2048X39),
      .Name    ("ram_sp 3000x39")
  ) u_sp5 (
      .done_o(done[5])
  );
  tb_ram_sp_cfg #(
      .Depth   (256),
      .Width   (21),
      .ExpShape(SP_FAKERAM7_256X32),
      .Name    ("ram_sp 256x21")
  ) u_sp6 (
      .done_o(done[6])
  );
  tb_ram_sp_cfg #(
      .Depth   (128),
      .Width   (100),
      .ExpShape(SP_FAKERAM7_128X64),
      .Name    ("ram_sp 128x100")
  ) u_sp7 (
      .done_o(done[7])
  );
  tb_ram_1r1w_cfg #(
      .Depth   (16),
      .Width   (16),
      .ExpShape(-1),
      .Name    ("ram_1r1w 16x16")
  ) u_rf0 (
      .done_o(done[8])
  );
  tb_ram_1r1w_cfg #(
      .Depth   (256),
      .Width   (64),
      .ExpShape(RF_FAKEREGFILE_128X64),
      .Name    ("ram_1r1w 256x64")
  ) u_rf1 (
      .done_o(done[9])
  );
  tb_ram_1r1w_cfg #(
      .Depth   (64),
      .Width   (100),
      .ExpShape(RF_FAKEREGFILE_64X64),
      .Name    ("ram_1r1w 64x100")
  ) u_rf2 (
      .done_o(done[10])
  );
  tb_ram_1r1w_cfg #(
      .Depth   (100),
      .Width   (50),
      .ExpShape(RF_FAKEREGFILE_128X64),
      .Name    ("ram_1r1w 100x50")
  ) u_rf3 (
      .done_o(done[11])
  );

  initial begin : watchdog
    #10ms;
    tb_fail("ram", "watchdog");
  end

  initial begin : main
    #1;  // after every test has cleared its done flag
    wait (&done);
    tb_pass("ram");
    $finish;
  end

endmodule : tb_ram
