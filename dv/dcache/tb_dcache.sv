// tb_dcache: unit bench of ib_dside (the D-cache with its uncached and device paths and the AXI4
// data master) as ib_complex instances it, written from the specification's D-cache chapter and
// the interface chapter. The classes of ib_dcache_tb_pkg drive every core-side port (read port
// with deny/live/oldest, drain, sequenced port, device port, cache control, injection, timeout
// inputs) and the AXI slave; the checkers compare every answer with the reference memory and
// check the protocols. ib_dc_test runs the phases. Every class samples at the falling edge and
// drives 1 ps after the rising edge, in a fixed order, from the loop below.
// A cycle watchdog ends the run with FAIL. Configuration: ib_pkg::IbCfgDefault (define
// IB_CFG_CHANNEL for the channel configuration).
`include "ib_axi_typedef.svh"

module tb_dcache;
  import ib_pkg::*;
  import ib_dcache_pkg::*;
  import ib_common_tb_pkg::*;
  import ib_dcache_tb_pkg::*;

  localparam int unsigned DataW = Cfg.AxiDataWidth;
  localparam int unsigned IdW = Cfg.AxiIdWidth;
  localparam longint unsigned WatchdogCycles = 2_000_000;

  `IB_AXI_TYPEDEF_AX(ax_chan_t, IdW)
  `IB_AXI_TYPEDEF_W(w_chan_t, DataW)
  `IB_AXI_TYPEDEF_B(b_chan_t, IdW)
  `IB_AXI_TYPEDEF_R(r_chan_t, IdW, DataW)

  logic clk;
  wire  rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ib_dc_lsu_if lsu (.clk(clk));
  ib_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  assign rst_n = lsu.rst_n;

  ax_chan_t aw;
  w_chan_t  w;
  b_chan_t  b;
  ax_chan_t ar;
  r_chan_t  r;

  assign axi.awid    = aw.id;
  assign axi.awaddr  = aw.addr;
  assign axi.awlen   = aw.len;
  assign axi.awsize  = aw.size;
  assign axi.awburst = aw.burst;
  assign axi.awlock  = aw.lock;
  assign axi.awcache = aw.cache;
  assign axi.awprot  = aw.prot;
  assign axi.awqos   = aw.qos;
  assign axi.wdata   = 64'(w.data);
  assign axi.wstrb   = 8'(w.strb);
  assign axi.wlast   = w.last;
  assign axi.arid    = ar.id;
  assign axi.araddr  = ar.addr;
  assign axi.arlen   = ar.len;
  assign axi.arsize  = ar.size;
  assign axi.arburst = ar.burst;
  assign axi.arlock  = ar.lock;
  assign axi.arcache = ar.cache;
  assign axi.arprot  = ar.prot;
  assign axi.arqos   = ar.qos;
  assign b.id        = axi.bid;
  assign b.resp      = axi.bresp;
  assign r.id        = axi.rid;
  assign r.data      = DataW'(axi.rdata);
  assign r.resp      = axi.rresp;
  assign r.last      = axi.rlast;

  ib_dside #(
      .Cfg      (Cfg),
      .aw_chan_t(ax_chan_t),
      .w_chan_t (w_chan_t),
      .b_chan_t (b_chan_t),
      .ar_chan_t(ax_chan_t),
      .r_chan_t (r_chan_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cache_ctl_i    (lsu.ctl),
      .pma_i          ('0),
      .excl_retry_i   (8'd15),
      .excl_fail_o    (),
      .dc_busy_o      (lsu.dc_busy),
      .core_idle_o    (lsu.core_idle),
      .wr_idle_o      (lsu.wr_idle),
      .rd_valid_i     (lsu.rd_valid),
      .rd_spec_i      (lsu.rd_spec),
      .rd_row_addr_i  (lsu.rd_req.addr[3+:ib_dcache_pkg::dc_row_addr_w(Cfg)]),
      .rd_req_i       (lsu.rd_req),
      .rd_gnt_o       (lsu.rd_gnt),
      .rd_rsp_valid_o (lsu.rd_rsp_valid),
      .rd_rsp_o       (lsu.rd_rsp),
      .rd_deny_i      (lsu.rd_deny),
      .rd_live_i      (lsu.rd_live),
      .rd_oldest_i    (lsu.rd_oldest),
      .st_valid_i     (lsu.st_valid),
      .st_req_i       (lsu.st_req),
      .st_gnt_o       (lsu.st_gnt),
      .dcs_valid_i    (lsu.dcs_valid),
      .dcs_req_i      (lsu.dcs_req),
      .dcs_gnt_o      (lsu.dcs_gnt),
      .dcs_done_o     (lsu.dcs_done),
      .dcs_rsp_o      (lsu.dcs_rsp),
      .evict_valid_o  (lsu.evict_valid),
      .evict_addr_o   (lsu.evict_addr),
      .evict_set_o    (lsu.evict_set),
      .dev_valid_i    (lsu.dev_valid),
      .dev_req_i      (lsu.dev_req),
      .dev_ready_o    (lsu.dev_ready),
      .dev_rsp_valid_o(lsu.dev_rsp_valid),
      .dev_rsp_o      (lsu.dev_rsp),
      .aw_valid_o     (axi.awvalid),
      .aw_o           (aw),
      .aw_ready_i     (axi.awready),
      .w_valid_o      (axi.wvalid),
      .w_o            (w),
      .w_ready_i      (axi.wready),
      .b_valid_i      (axi.bvalid),
      .b_i            (b),
      .b_ready_o      (axi.bready),
      .ar_valid_o     (axi.arvalid),
      .ar_o           (ar),
      .ar_ready_i     (axi.arready),
      .r_valid_i      (axi.rvalid),
      .r_i            (r),
      .r_ready_o      (axi.rready),
      .timeout_limit_i(lsu.timeout_limit),
      .timeout_force_i(lsu.timeout_force),
      .err_valid_o    (lsu.err_valid),
      .err_o          (lsu.err),
      .axi_err_valid_o(lsu.axi_err_valid),
      .axi_err_o      (lsu.axi_err),
      .perf_miss_o    (lsu.perf_miss),
      .inj_i          (lsu.inj),
      .inj_done_o     (lsu.inj_done),
      .inj_tag_done_o (lsu.inj_tag_done)
  );

  ib_dc_test test;

  initial begin : watchdog
    wait (lsu.cycle >= WatchdogCycles);
    tb_fail(Name, $sformatf("watchdog: %0d cycles", WatchdogCycles));
  end

  initial begin
    axi.bus_bytes = DataW / 8;
    lsu.rst_n     = 1'b0;
    test          = new(lsu, axi);
    fork
      test.cycle_loop();
    join_none
    test.run();
    $finish;
  end
endmodule : tb_dcache
